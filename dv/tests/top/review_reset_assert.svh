// review_reset_assert: rst_n or presetn asserted just before each edge around a carrier-loop
// commit that waits for its dump boundary
// About 1.2e5 clocks.

localparam int RESET_SWEEP_EDGES = 72;
localparam real RESET_LEAD_NS = CLK_PERIOD_NS / 8.0;
localparam int RESET_HOLD_CLOCKS = 6;
localparam longint unsigned RESET_SETTLE_CLOCKS = 400;

typedef struct {
  real preset_hz;
  int  wide_d;
  int  amp_floor;
} reset_set_t;

// reciprocal of the clamped amplitude for a silent input, from the numerics section
function automatic longint recip_of_floor(input int amp_floor);
  longint a;
  a = (amp_floor < 1) ? 64'd1 : longint'(amp_floor);
  while (a < (64'd1 << 23)) a = a * 2;
  return ((64'd1 << 47) / a > (64'd1 << 24) - 1) ? (64'd1 << 24) - 1 : (64'd1 << 47) / a;
endfunction

task automatic reset_set_write(input reset_set_t set);
  longint preset;
  preset = u_ref.hz_to_fcw(set.preset_hz);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_PRESET_LO, preset[31:0]);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_PRESET_HI, 32'(preset[39:32]));
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_LOOP,
            (32'(set.wide_d) << RBX_CPLL_LOOP_WIDE_D_LSB) | (32'd6 << RBX_CPLL_LOOP_TRACK_D_LSB) |
            (32'd4 << RBX_CPLL_LOOP_AMP_SHIFT_LSB));
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_AMP_FLOOR, 32'(set.amp_floor));
endtask

// which of the two sets the loop runs: 0 first, 1 second, -1 neither or a mixture
task automatic reset_set_seen(input reset_set_t first, input reset_set_t second, output int which,
                              output string seen);
  logic [31:0] lo;
  logic [31:0] hi;
  logic [31:0] recip;
  longint freq;
  int state;
  bit track_set;
  int d;
  bit match[2];
  reset_set_t sets[2];
  sets[0] = first;
  sets[1] = second;
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_FREQ_LO, lo);
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_FREQ_HI, hi);
  stat_read(RBX_BLK_CPLL, RBX_CPLL_S_RECIP, recip);
  cpll_read_state(state, track_set, d);
  freq = u_ref.sign_extend_fcw({hi[7:0], lo});
  for (int k = 0; k < 2; k++) begin
    match[k] = freq == u_ref.hz_to_fcw(sets[k].preset_hz) && d == sets[k].wide_d &&
        longint'(recip[24:0]) == recip_of_floor(sets[k].amp_floor);
  end
  which = match[0] ? 0 : (match[1] ? 1 : -1);
  seen = $sformatf("state %0d, frequency word %0d, d %0d, reciprocal %0d", state, freq, d,
                   recip[24:0]);
endtask

// COMMIT write aligned to a new loop word, reset pin low RESET_LEAD_NS before edge k after it
task automatic commit_with_reset(input int edge_index, input bit use_presetn);
  longint unsigned start;
  start = cycle;
  do @(negedge clk); while (u_dut.cpll_freq_new !== 1'b1 && cycle - start < 1000);
  check(u_dut.cpll_freq_new === 1'b1, "new loop words every dump");
  fork
    reg_write(RBX_SYS_COMMIT, 32'd1 << RBX_GRP_CPLL);
    begin
      do @(negedge clk); while (!(psel && penable && pwrite && paddr == RBX_SYS_COMMIT && pready));
      #(CLK_PERIOD_NS / 2.0 + edge_index * CLK_PERIOD_NS - RESET_LEAD_NS);
      if (use_presetn) presetn = 1'b0;
      else rst_n = 1'b0;
    end
  join
  repeat (RESET_HOLD_CLOCKS) @(posedge clk);
  #(CLK_PERIOD_NS / 4.0);
  if (use_presetn) begin
    presetn = 1'b1;
    u_ref.reset_registers();
  end else begin
    rst_n = 1'b1;
    u_ref.reset_core();
  end
endtask

task automatic setup_cpll_for_reset(input reset_set_t set);
  cpll_setup_t setup;
  setup = cpll_default(set.preset_hz);
  setup.wide_d = set.wide_d;
  setup.amp_floor = set.amp_floor;
  cpll_write(setup);
endtask

task automatic reset_bring_up(input reset_set_t set);
  ddc_enable();
  setup_cpll_for_reset(set);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 2000);
endtask

task automatic test_review_reset_assert();
  reset_set_t old_set;
  reset_set_t new_set;
  logic [31:0] data;
  int which;
  string seen;
  int first_new;
  bit order_ok;
  int mixed;
  set_watchdog(400_000);
  start_up();

  // silent input, so the loop holds its preset and the reciprocal shows the floor
  u_gen.set_enable(1'b0);
  old_set.preset_hz = 12_345.0;
  old_set.wide_d = 3;
  old_set.amp_floor = 'h3000;
  new_set.preset_hz = -23_456.0;
  new_set.wide_d = 4;
  new_set.amp_floor = 'h5000;
  reset_bring_up(old_set);
  wait_clocks(RESET_SETTLE_CLOCKS);
  reset_set_seen(old_set, new_set, which, seen);
  check(which == 0, $sformatf("first set running before the sweep: %s", seen));

  // rst_n sweep: the commit completes whole or is cancelled whole, and only once the
  // acknowledge edge has passed
  first_new = -1;
  order_ok = 1'b1;
  mixed = 0;
  for (int edge_index = 0; edge_index < RESET_SWEEP_EDGES; edge_index++) begin
    reset_set_write(old_set);
    commit(1 << RBX_GRP_CPLL, 2000);
    wait_clocks(RESET_SETTLE_CLOCKS);
    reset_set_write(new_set);
    commit_with_reset(edge_index, 1'b0);
    wait_clocks(RESET_SETTLE_CLOCKS);
    reg_read(RBX_SYS_COMMIT, data);
    check(data[RBX_GRP_N-1:0] == '0, "nothing pending after the core reset");
    reset_set_seen(old_set, new_set, which, seen);
    if (which < 0) begin
      mixed++;
      check(1'b0, $sformatf(
            "rst_n %.2f ns before edge %0d: neither set whole (%s)", RESET_LEAD_NS, edge_index, seen
            ));
    end
    if (which == 1 && first_new < 0) first_new = edge_index;
    if (which == 0 && first_new >= 0) order_ok = 1'b0;
    if (which == 1) u_ref.commit_taken(RBX_BLK_CPLL);
  end
  $display("rst_n sweep: new set from edge %0d on, %0d mixed results, order %s", first_new, mixed,
           order_ok ? "monotonic" : "broken");
  check(first_new > 0, $sformatf("sweep saw both outcomes (first new set at edge %0d)", first_new));
  check(order_ok, "old set before the acknowledge edge and new set after it");

  // presetn sweep: whatever the edge, the units end on the reset configuration
  for (int edge_index = 0; edge_index < RESET_SWEEP_EDGES; edge_index++) begin
    int state;
    bit track_set;
    int d;
    bit shadow_reset;
    reset_bring_up(old_set);
    wait_clocks(RESET_SETTLE_CLOCKS);
    reset_set_write(new_set);
    commit_with_reset(edge_index, 1'b1);
    wait_clocks(16);
    reg_read(RBX_SYS_COMMIT, data);
    check(data[RBX_GRP_N-1:0] == '0, "nothing pending after the register reset");
    shadow_reset = 1'b1;
    for (int w = 0; w < RBX_CPLL_NCFG; w++) begin
      reg_read(u_ref.cfg_addr(RBX_BLK_CPLL, w), data);
      if (data != u_ref.cfg_reset_value(RBX_BLK_CPLL, w)) shadow_reset = 1'b0;
    end
    cpll_read_state(state, track_set, d);
    check(shadow_reset && state == int'(RBX_CPLL_ST_IDLE) && !carrier_locked(), $sformatf(
          "presetn %.2f ns before edge %0d: shadow reset %0d, loop state %0d",
          RESET_LEAD_NS,
          edge_index,
          shadow_reset,
          state
          ));
  end
endtask
