// Reference selection properties: the rule of each clock, the change strobe, event and count
//
// The checker keeps its own copy of the policy in use, loaded at every take (reload or commit
// acknowledge), and checks each clock's move of ref_sel against the rule of the clock before.
module rbx_refsel_props (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cfg_shadow,
    input logic [31:0] cfg_committed,
    input logic        cfg_reload,
    input logic        cfg_ack,
    input logic        lock0,
    input logic        lock1,
    input logic        ref_sel,
    input logic        ref_change,
    input logic        evt_change,
    input logic [63:0] stat_data
);

  localparam logic [1:0] AUTO = 2'd2;

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  wire        take = cfg_reload | cfg_ack;
  wire [31:0] source = cfg_reload ? cfg_committed : cfg_shadow;
  wire [31:0] changes = stat_data[63:32];
  wire [31:0] state = stat_data[31:0];

  // policy in use
  logic [1:0] mode;
  logic       pref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode <= 2'd0;
      pref <= 1'b0;
    end else if (take) begin
      mode <= source[1:0];
      pref <= source[4];
    end
  end

  // the clock before
  logic        run_last;
  logic        take_last;
  logic [ 1:0] source_mode_last;
  logic        source_pref_last;
  logic [ 1:0] mode_last;
  logic        lock0_last;
  logic        lock1_last;
  logic        sel_last;
  logic        change_last;
  logic [31:0] changes_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_last <= 1'b0;
    end else begin
      run_last <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    take_last <= take;
    source_mode_last <= source[1:0];
    source_pref_last <= source[4];
    mode_last <= mode;
    lock0_last <= lock0;
    lock1_last <= lock1;
    sel_last <= ref_sel;
    change_last <= ref_change;
    changes_last <= changes;
  end

  wire active_lock_last = sel_last ? lock1_last : lock0_last;
  wire other_lock_last = sel_last ? lock0_last : lock1_last;
  wire new_lock_last = ref_sel ? lock1_last : lock0_last;
  wire take_choice = (source_mode_last != AUTO) ? source_mode_last[0] :
                     (lock0_last != lock1_last) ? lock1_last : source_pref_last;
  wire moved = ref_sel != sel_last;

  logic reset_ok;
  logic strobe_ok;
  logic take_ok;
  logic fixed_ok;
  logic auto_ok;
  logic locked_ok;
  logic event_ok;
  logic count_ok;
  logic state_ok;

  assign reset_ok  = run_last || (!ref_sel && !evt_change && changes == 32'd0);
  assign strobe_ok = !run_last || (moved == change_last);
  assign take_ok   = !(run_last && take_last) || (ref_sel == take_choice);
  assign fixed_ok  = !(run_last && !take_last && mode_last != AUTO) || !moved;
  assign auto_ok   = !(run_last && !take_last && mode_last == AUTO) ||
                     (moved == (!active_lock_last && other_lock_last));
  assign locked_ok = !(run_last && !take_last && mode_last == AUTO && moved) || new_lock_last;
  assign event_ok  = !run_last || (evt_change == change_last);
  assign count_ok  = !run_last || (changes == changes_last + {31'd0, change_last});
  assign state_ok  = state == {25'd0, pref, mode, 1'b0, lock1, lock0, ref_sel};

`ifdef FORMAL
  always @(*) begin
    if (rst_n && reset_seen) begin
      assert (reset_ok);
      assert (strobe_ok);
      assert (take_ok);
      assert (fixed_ok);
      assert (auto_ok);
      assert (locked_ok);
      assert (event_ok);
      assert (count_ok);
      assert (state_ok);
    end
  end
`else
  a_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reset_ok);
  a_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) strobe_ok);
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_ok);
  a_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fixed_ok);
  a_auto :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) auto_ok);
  a_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) locked_ok);
  a_event :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) event_ok);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count_ok);
  a_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) state_ok);
`endif

endmodule
