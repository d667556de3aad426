// rbx_refsel against a clock model of the selection rule: reload, commits, locks, events and counts
module tb_refsel_rules;

  `include "rbx_ref_regs.vh"

  localparam int NCFG = RBX_REF_NCFG;
  localparam int NSTAT = RBX_REF_NSTAT;
  localparam int RANDOM_CLOCKS = 100000;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg rst_n = 1'b0;
  reg [32*NCFG-1:0] cfg_shadow = '0;
  reg [32*NCFG-1:0] cfg_committed = '0;
  reg cfg_reload = 1'b0;
  reg cfg_pending = 1'b0;
  reg lock0 = 1'b0;
  reg lock1 = 1'b0;
  wire cfg_ack;
  wire [32*NSTAT-1:0] stat_data;
  wire ref_sel;
  wire ref_change;
  wire evt_change;

  rbx_refsel #(
      .NCFG (NCFG),
      .NSTAT(NSTAT)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .cfg_ack      (cfg_ack),
      .stat_data    (stat_data),
      .lock0        (lock0),
      .lock1        (lock1),
      .ref_sel      (ref_sel),
      .ref_change   (ref_change),
      .evt_change   (evt_change)
  );

  function automatic logic [31:0] policy(input logic [1:0] mode, input logic pref);
    logic [31:0] word = '0;
    word[RBX_REF_POLICY_MODE_LSB+:RBX_REF_POLICY_MODE_W] = mode;
    word[RBX_REF_POLICY_PREF] = pref;
    return word;
  endfunction

  // register file stand-in: a commit is pending from the clock after the write
  always @(posedge clk) begin
    if (cfg_ack) begin
      cfg_committed <= cfg_shadow;
      cfg_pending   <= 1'b0;
    end
  end

  // clock model
  logic model_sel = 1'b0;
  logic model_evt = 1'b0;
  logic [31:0] model_changes = '0;
  logic [1:0] model_mode = RBX_REF_MODE_CH0;
  logic model_pref = 1'b0;
  logic model_run = 1'b0;

  function automatic logic rule(input logic take, input logic [1:0] mode, input logic pref,
                                input logic sel, input logic l0, input logic l1);
    if (take) begin
      if (mode != RBX_REF_MODE_AUTO) return mode[0];
      if (l0 != l1) return l1;
      return pref;
    end
    if (mode == RBX_REF_MODE_AUTO && !(sel ? l1 : l0) && (sel ? l0 : l1)) return !sel;
    return sel;
  endfunction

  int failures = 0;
  int checks = 0;
  int changes_seen = 0;
  int takes = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures < 12) $display("%0t: %s", $time, what);
    end
  endtask

  // The model reads the inputs just before the edge, as the unit does.
  logic [31:0] take_word;
  logic take_now;
  logic next_sel;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_sel     <= 1'b0;
      model_evt     <= 1'b0;
      model_changes <= '0;
      model_mode    <= RBX_REF_MODE_CH0;
      model_pref    <= 1'b0;
      model_run     <= 1'b0;
    end else begin
      take_now = cfg_reload || (model_run && cfg_pending);
      take_word = cfg_reload ? cfg_committed[31:0] : cfg_shadow[31:0];
      check(cfg_ack == (model_run && cfg_pending && !cfg_reload), "cfg_ack");
      if (take_now) begin
        takes++;
        next_sel = rule(1'b1, take_word[RBX_REF_POLICY_MODE_LSB+:2], take_word[RBX_REF_POLICY_PREF],
                        model_sel, lock0, lock1);
        model_mode <= take_word[RBX_REF_POLICY_MODE_LSB+:2];
        model_pref <= take_word[RBX_REF_POLICY_PREF];
      end else begin
        next_sel = rule(1'b0, model_mode, model_pref, model_sel, lock0, lock1);
      end
      check(ref_change == (next_sel != model_sel), "ref_change in the decision clock");
      model_sel <= next_sel;
      model_evt <= next_sel != model_sel;
      if (next_sel != model_sel) model_changes <= model_changes + 1;
      model_run <= 1'b1;
    end
  end

  // outputs against the model, just after each edge
  always @(negedge clk) begin
    if (rst_n) begin
      check(ref_sel == model_sel, "ref_sel");
      check(evt_change == model_evt, "evt_change");
      check(stat_data[32*RBX_REF_S_CHANGES+:32] == model_changes, "CHANGES");
      check(stat_data[32*RBX_REF_S_STATE+RBX_REF_STATE_ACTIVE] == model_sel, "STATE.ACTIVE");
      check(stat_data[32*RBX_REF_S_STATE+RBX_REF_STATE_LOCK0] == lock0, "STATE.LOCK0");
      check(stat_data[32*RBX_REF_S_STATE+RBX_REF_STATE_LOCK1] == lock1, "STATE.LOCK1");
      check(stat_data[32*RBX_REF_S_STATE+RBX_REF_STATE_MODE_LSB+:2] == model_mode, "STATE.MODE");
      check(stat_data[32*RBX_REF_S_STATE+RBX_REF_STATE_PREF] == model_pref, "STATE.PREF");
      if (evt_change) changes_seen++;
    end
  end

  // inputs change away from the edge
  task automatic clocks(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic core_reset(input logic [31:0] committed);
    @(negedge clk);
    rst_n = 1'b0;
    cfg_committed = committed;
    cfg_shadow = committed;
    cfg_pending = 1'b0;
    clocks(2);
    rst_n = 1'b1;
    cfg_reload = 1'b1;
    @(negedge clk);
    cfg_reload = 1'b0;
  endtask

  task automatic commit(input logic [31:0] word);
    cfg_shadow = word;
    cfg_pending = 1'b1;
    @(negedge clk);
    while (cfg_pending) @(negedge clk);
  endtask

  task automatic expect_sel(input logic want, input string what);
    check(ref_sel == want, what);
  endtask

  initial begin
    // fixed channel 0 from reset: no change
    core_reset(policy(RBX_REF_MODE_CH0, 1'b0));
    clocks(4);
    expect_sel(1'b0, "fixed 0 after reset");
    check(model_changes == 0, "no change after a reset to channel 0");
    lock1 = 1'b1;
    clocks(4);
    expect_sel(1'b0, "fixed 0 ignores lock");

    // a committed fixed channel 1 is taken on the reload clock, which is a decision clock
    core_reset(policy(RBX_REF_MODE_CH1, 1'b0));
    expect_sel(1'b1, "fixed 1 from the reload");
    check(model_changes == 1, "reload change counted");
    lock1 = 1'b0;
    lock0 = 1'b1;
    clocks(4);
    expect_sel(1'b1, "fixed 1 ignores lock");

    // automatic with both or neither locked takes the preferred channel
    commit(policy(RBX_REF_MODE_AUTO, 1'b0));
    expect_sel(1'b0, "auto, one in lock");
    lock1 = 1'b1;
    commit(policy(RBX_REF_MODE_AUTO, 1'b1));
    expect_sel(1'b1, "auto, both in lock, preferred 1");
    lock0 = 1'b0;
    lock1 = 1'b0;
    commit(policy(RBX_REF_MODE_AUTO, 1'b0));
    expect_sel(1'b0, "auto, neither in lock, preferred 0");

    // non-revertive: the reference moves to the channel in lock and stays there
    lock1 = 1'b1;
    clocks(2);
    expect_sel(1'b1, "auto moves to the locked channel");
    lock0 = 1'b1;
    clocks(4);
    expect_sel(1'b1, "auto does not return to the preferred channel");
    lock1 = 1'b0;
    clocks(2);
    expect_sel(1'b0, "auto leaves the channel that lost lock");
    lock0 = 1'b0;
    clocks(4);
    expect_sel(1'b0, "auto stays with neither in lock");

    // a fixed commit names its channel whatever the locks
    lock0 = 1'b1;
    commit(policy(RBX_REF_MODE_CH1, 1'b0));
    expect_sel(1'b1, "fixed 1 commit");

    // random locks and commits against the model
    for (int n = 0; n < RANDOM_CLOCKS; n++) begin
      @(negedge clk);
      if ($urandom_range(0, 15) == 0) lock0 = !lock0;
      if ($urandom_range(0, 15) == 0) lock1 = !lock1;
      if (!cfg_pending && $urandom_range(0, 99) == 0) begin
        cfg_shadow = policy(2'($urandom_range(0, 2)), 1'($urandom_range(0, 1)));
        cfg_pending = 1'b1;
      end
      if ($urandom_range(0, 19999) == 0) core_reset(policy(2'($urandom_range(0, 2)), 1'($urandom_range(0, 1))));
    end

    clocks(4);
    if (changes_seen < 1000 || takes < 500) begin
      $display("TEST FAILED: refsel_rules: too little activity (%0d changes, %0d takes)", changes_seen, takes);
      $fatal(1);
    end
    $display("refsel_rules: %0d checks, %0d changes, %0d takes", checks, changes_seen, takes);
    if (failures == 0) begin
      $display("TEST PASSED: refsel_rules");
    end else begin
      $display("TEST FAILED: refsel_rules: %0d checks failed", failures);
      $fatal(1, "refsel_rules");
    end
    $finish;
  end

endmodule
