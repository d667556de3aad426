// Two uplink channels: start-up of both receivers, the reference registers and the switch watch

// dual_common.svh brings the reference registers where both groups share a build
`ifndef RBX_DUAL_TESTS
`include "rbx_ref_regs.vh"
`endif

// channel 1's antenna sits 3 ns further down the path, with its own carrier phase
localparam real SWITCH_PATH_NS = 3.0;
localparam real SWITCH_PATH_RAD = 1.0;
// channel 1's extra path in use, which a test may set before the start
real switch_path_ns = SWITCH_PATH_NS;

// The lock floor at its largest passes a window only above a sample SNR of 1/64 at 8 Msps, so a
// fade of the reference from 83 to 48 dBHz fails every window. The DLL's lock threshold sits at
// 0.008 of the clean prompt, below the faded one, and its loss count at the largest, so that the
// DLL keeps code lock through the fade. The carrier loop's amplitude floor comes down to a quarter
// of the faded carrier before the fade, so that the loop keeps its bandwidth.
localparam int SWITCH_FLOOR = 16'hFFFF;
localparam real SWITCH_NOISE_CN0 = 83.0;
localparam real SWITCH_FADE_DB = -35.0;
localparam real SWITCH_FADE_S = 0.5e-3;
localparam real SWITCH_FADED_AMP_FLOOR = 0.0068;
localparam real SWITCH_RDLL_THR_FRAC = 0.008;
localparam int SWITCH_RDLL_LOSS_CNT = 255;

// The first word of the new reference comes within one tracking dump (2^6 samples) of the switch
// clock and is applied 48 clocks later.
localparam int SWITCH_EXACT_MAX_CLOCKS = 512 + 48 + 2;

localparam longint unsigned SWITCH_WAIT_MAX = 600_000;

function automatic logic switch_ref_sel();
  return u_dut.ref_sel;
endfunction

// ---------------------------------------------------------------------
// reference registers

task automatic switch_policy_write(input logic [1:0] mode, input bit pref);
  reg_write(u_ref.cfg_addr(RBX_BLK_REF, RBX_REF_W_POLICY),
            (32'(mode) << RBX_REF_POLICY_MODE_LSB) | (32'(pref) << RBX_REF_POLICY_PREF));
endtask

task automatic switch_policy_commit(input logic [1:0] mode, input bit pref);
  switch_policy_write(mode, pref);
  commit(1 << RBX_GRP_REF, 64);
endtask

task automatic switch_ref_read(output logic [31:0] state, output logic [31:0] changes);
  reg_read(u_ref.stat_addr(RBX_BLK_REF, RBX_REF_S_STATE), state);
  reg_read(u_ref.stat_addr(RBX_BLK_REF, RBX_REF_S_CHANGES), changes);
endtask

task automatic switch_ref_check(input bit active, input int changes, input string what);
  logic [31:0] state;
  logic [31:0] count;
  switch_ref_read(state, count);
  check(state[RBX_REF_STATE_ACTIVE] == active && count == 32'(changes), $sformatf(
        "%s: reference %0d after %0d changes (STATE 0x%08h CHANGES %0d)", what, active, changes,
        state, count));
endtask

// both channels' carrier lock, read from the reference STATE
task automatic switch_wait_locks(input bit want0, input bit want1, input longint unsigned max_clocks,
                               input string what);
  logic [31:0] state;
  logic [31:0] count;
  longint unsigned start;
  start = cycle;
  forever begin
    switch_ref_read(state, count);
    if (state[RBX_REF_STATE_LOCK0] == want0 && state[RBX_REF_STATE_LOCK1] == want1) break;
    if (cycle - start > max_clocks)
      fail($sformatf("%s: carrier locks %0d%0d not reached within %0d clocks (STATE 0x%08h)",
                     what, want1, want0, max_clocks, state));
    wait_clocks(1024);
  end
  $display("%s: carrier locks %0d%0d after %0d clocks", what, want1, want0, cycle - start);
endtask

task automatic chan_reset_write(input logic [1:0] bits);
  reg_write(RBX_SYS_CHAN_RESET, 32'(bits));
endtask

// ---------------------------------------------------------------------
// receivers

// DLL control word of rng_write_units with a longer loss count
function automatic logic [31:0] switch_rdll_ctrl();
  return (32'd1 << RBX_RDLL_CTRL_EN) | (32'(rng_quarter) << RBX_RDLL_CTRL_QUARTER) |
      (32'd1 << RBX_RDLL_CTRL_AID_EN) | (32'(rng_dump_log2) << RBX_RDLL_CTRL_D_LSB) |
      (32'd4 << RBX_RDLL_CTRL_AMP_SHIFT_LSB) | (32'd16 << RBX_RDLL_CTRL_LOCK_CNT_LSB) |
      (32'(SWITCH_RDLL_LOSS_CNT) << RBX_RDLL_CTRL_LOSS_CNT_LSB);
endfunction

// Both antennas on one uplink, both receivers locked, the coherent downlink with ranging
// (regenerative build) or the turnaround (transparent build), and channel 0 the reference under
// the fixed policy of the reset. Like rng_start, it runs in a process of its own.
real switch_start_doppler_hz;
bit switch_start_req = 1'b0;

always begin
  wait (switch_start_req);
  switch_start_now(switch_start_doppler_hz);
  switch_start_req = 1'b0;
end

task automatic switch_start(input real doppler_hz);
  wait (!switch_start_req);
  switch_start_doppler_hz = doppler_hz;
  switch_start_req = 1'b1;
  wait (!switch_start_req);
endtask

task automatic switch_start_now(input real doppler_hz);
  cpll_setup_t setup;
  if (BUILD == RBX_BUILD_TRANSP) rng_nominal_clocks = TRANSP_NOMINAL_CLOCKS;
  void'($value$plusargs("RNG_NOMINAL=%f", rng_nominal_clocks));
  start_up();
  uplink_carrier(RNG_CARRIER_AMP, doppler_hz, 0.0, 999.0);
  rng_uplink_code(rng_chip_rate);
  u_gen.set_path(1, switch_path_ns, SWITCH_PATH_RAD);
  setup = cpll_default(doppler_hz + 100.0);
  setup.track_bl_hz = 300.0;
  setup.track_d = 6;
  setup.loss_count = 1;

  // channel 0 with the downlink and ranging units
  ddc_enable();
  cpll_write(setup);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_FLOOR, 32'(SWITCH_FLOOR));
  xnco_write(1'b1, 1'b1, RNG_M, RNG_N, 0.0);
  dlmod_write(1'b1, 0.9, 0.0, 1'b0, 0.0, 0.0, RNG_DOWN_INDEX);
  if (BUILD == RBX_BUILD_REGEN) begin
    rng_write_units(1'b1, SWITCH_RDLL_THR_FRAC);
    cfg_write(RBX_BLK_RDLL, RBX_RDLL_W_CTRL, switch_rdll_ctrl());
    commit(
        (1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD) |
               (1 << RBX_GRP_RDLL) | (1 << RBX_GRP_RACQ) | (1 << RBX_GRP_RGEN),
        4000);
  end else begin
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_HANDOVER, 32'(TRANSP_HANDOVER_SETTLE) << RBX_CPLL_SETTLE_LSB);
    transp_rgen_write(1'b1, TRANSP_GAIN);
    commit(
        (1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO) | (1 << RBX_GRP_DLMOD) |
               (1 << RBX_GRP_RGEN),
        4000);
  end

  // channel 1
  rx_page = 1'b1;
  ddc_enable();
  cpll_write(setup);
  cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_FLOOR, 32'(SWITCH_FLOOR));
  if (BUILD == RBX_BUILD_TRANSP)
    cfg_write(RBX_BLK_CPLL, RBX_CPLL_W_HANDOVER, 32'(TRANSP_HANDOVER_SETTLE) << RBX_CPLL_SETTLE_LSB);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL), 4000);
  rx_page = 1'b0;

  switch_wait_locks(1'b1, 1'b1, 1_400_000, "start");
endtask

// ---------------------------------------------------------------------
// switch watch

// From switch_watch_start on, every change of the reference is logged with its switch clock (the
// first clock in which ref_sel names the new channel), xnco_exact in that clock and the next rise
// of xnco_exact. The downlink is held against M/N times the reference's uplink NCO, which jumps by
// the phase difference of the two NCOs in the switch clock, so that clock takes the step before
// it. The largest DAC phase step is kept over each stretch and over SWITCH_STEP_SPAN clocks either
// side of each switch. Everything is sampled at the rising edge, so it belongs to the clock that
// the edge ends, which is the clock that cycle still counts.
localparam int SWITCH_STEP_SPAN = 1024;

bit switch_watch = 1'b0;
bit switch_expect_on = 1'b0;
real switch_ratio = 1.0;
logic switch_sel_q = 1'b0;
real switch_up_last = 0.0;
real switch_up_step = 0.0;
real switch_expect = 0.0;
real switch_dac_last = 0.0;
stats_t switch_downlink_residual;
longint switch_residual_low_clock = -1;
longint switch_residual_high_clock = -1;
real switch_lag_steps[RNG_XNCO_LAG+1];
int switch_lag_fill = 0;

longint switch_clock[$];
bit switch_to[$];
logic switch_exact[$];
longint switch_exact_rise[$];
real switch_step[$];
longint switch_exact_fall = -1;
longint switch_m_clock = -1;
longint switch_exact_first_low = -1;
logic [11:0] switch_m_q = '0;
longint switch_code_fall = -1;
real switch_step_max = 0.0;
real switch_step_ring[SWITCH_STEP_SPAN];
int switch_step_wr = 0;
int switch_step_left = 0;

always @(posedge clk) begin
  logic sel;
  real now;
  real step;
  real dac_step;
  if (switch_watch && rst_n === 1'b1) begin
    sel  = switch_ref_sel();
    now  = cpll_phase_cycles();
    step = now - switch_up_last;
    step = step - $floor(step + 0.5);
    dac_step = u_dac.phase_cycles - switch_dac_last;
    if (dac_step < 0.0) dac_step = -dac_step;
    switch_step_ring[switch_step_wr] = dac_step;
    switch_step_wr = (switch_step_wr + 1) % SWITCH_STEP_SPAN;
    if (dac_step > switch_step_max) switch_step_max = dac_step;

    if (sel !== switch_sel_q) begin
      real window_max;
      window_max = 0.0;
      foreach (switch_step_ring[k]) if (switch_step_ring[k] > window_max) window_max = switch_step_ring[k];
      switch_clock.push_back(longint'(cycle));
      switch_to.push_back(sel);
      switch_exact.push_back(u_dut.xnco_exact);
      switch_exact_rise.push_back(-1);
      switch_step.push_back(window_max);
      switch_step_left = SWITCH_STEP_SPAN;
      switch_exact_fall = -1;
      step = switch_up_step;
    end else begin
      if (switch_step_left > 0) begin
        if (dac_step > switch_step[$]) switch_step[$] = dac_step;
        switch_step_left--;
      end
      if (switch_exact_rise.size() > 0 && switch_exact_rise[$] < 0 && u_dut.xnco_exact === 1'b1)
        switch_exact_rise[$] = longint'(cycle);
      else if (switch_exact_rise.size() > 0 && switch_exact_rise[$] >= 0 &&
               u_dut.xnco_exact !== 1'b1 && switch_exact_fall < 0)
        switch_exact_fall = longint'(cycle);
    end
    if (u_dut.xnco_exact !== 1'b1 && switch_exact_first_low < 0)
      switch_exact_first_low = longint'(cycle);
    if (u_dut.xnco_m !== switch_m_q) switch_m_clock = longint'(cycle);
    switch_m_q = u_dut.xnco_m;
    if (BUILD == RBX_BUILD_REGEN && switch_code_fall < 0 && u_dut.rdll_code_lock !== 1'b1)
      switch_code_fall = longint'(cycle);

    // the DAC shows the turnaround NCO RNG_XNCO_LAG clocks late
    for (int k = RNG_XNCO_LAG; k > 0; k--) switch_lag_steps[k] = switch_lag_steps[k-1];
    switch_lag_steps[0] = step;
    if (switch_expect_on && switch_lag_fill <= RNG_XNCO_LAG) begin
      switch_lag_fill++;
      switch_expect = u_dac.phase_cycles;
    end else if (switch_expect_on) begin
      real residual;
      switch_expect += switch_ratio * switch_lag_steps[RNG_XNCO_LAG];
      residual = u_dac.phase_cycles - switch_expect;
      if (residual < switch_downlink_residual.low) switch_residual_low_clock = longint'(cycle);
      if (residual > switch_downlink_residual.high) switch_residual_high_clock = longint'(cycle);
      switch_downlink_residual = stats_add(switch_downlink_residual, residual);
    end
    switch_dac_last = u_dac.phase_cycles;
    switch_sel_q = sel;
    switch_up_last = now;
    switch_up_step = step;
  end
end

task automatic switch_watch_start(input real ratio);
  @(negedge clk);
  switch_clock.delete();
  switch_to.delete();
  switch_exact.delete();
  switch_exact_rise.delete();
  switch_step.delete();
  switch_exact_fall = -1;
  switch_code_fall = -1;
  switch_sel_q = switch_ref_sel();
  switch_m_q = u_dut.xnco_m;
  switch_m_clock = -1;
  switch_exact_first_low = -1;
  switch_up_last = cpll_phase_cycles();
  switch_up_step = 0.0;
  switch_dac_last = u_dac.phase_cycles;
  switch_ratio = ratio;
  switch_expect = u_dac.phase_cycles;
  switch_downlink_residual = stats_empty();
  foreach (switch_lag_steps[k]) switch_lag_steps[k] = 0.0;
  switch_lag_fill = 0;
  switch_expect_on = ratio > 0.0;
  switch_step_max = 0.0;
  foreach (switch_step_ring[k]) switch_step_ring[k] = 0.0;
  switch_watch = 1'b1;
endtask

// waits for the next switch, and a little beyond the step window after it
task automatic switch_wait(input int count, input longint unsigned max_clocks,
                                input string what);
  longint unsigned start;
  start = cycle;
  while (switch_clock.size() < count) begin
    @(posedge clk);
    if (cycle - start > max_clocks)
      fail($sformatf("%s: no switch of the reference within %0d clocks", what, max_clocks));
  end
  $display("%s: switch to channel %0d at clock %0d", what, switch_to[count-1],
           switch_clock[count-1]);
  wait_clocks(SWITCH_STEP_SPAN + 2);
endtask

// Rows T12 to T15 for switch k: EXACT low in the switch clock, high again within the given
// clocks, and from then on the turnaround checker runs in every clock.
task automatic switch_check_exact(input int k, input int min_clocks, input int max_clocks,
                                  input string what);
  longint unsigned checks_at_load;
  longint unsigned span;
  while (switch_exact_rise[k] < 0 && cycle - switch_clock[k] <= max_clocks + 4) @(posedge clk);
  $display("%s: EXACT %0d in the switch clock, high again %0d clocks after it", what,
           switch_exact[k], switch_exact_rise[k] - switch_clock[k]);
  check(switch_exact[k] === 1'b0, $sformatf("%s: EXACT low in the switch clock", what));
  check(switch_exact_rise[k] - switch_clock[k] >= min_clocks &&
            switch_exact_rise[k] - switch_clock[k] <= max_clocks,
        $sformatf("%s: EXACT back %0d to %0d clocks after the switch (took %0d)", what, min_clocks,
                  max_clocks,
                  switch_exact_rise[k] - switch_clock[k]));
  checks_at_load = u_dut.u_turnaround_chk.check_count;
  span = 16_384;
  wait_clocks(span);
  check(u_dut.u_turnaround_chk.check_count - checks_at_load >= span - 2, $sformatf(
        "%s: turnaround relation checked in every clock after the load (%0d of %0d)", what,
        u_dut.u_turnaround_chk.check_count - checks_at_load, span));
  check(switch_exact_fall < 0, $sformatf("%s: EXACT held since it returned (fell at %0d)", what,
                                       switch_exact_fall));
endtask

// the downlink across switch k: no DAC phase step beyond the ones before it
task automatic switch_check_continuity(input int k, input real baseline, input string what);
  $display("%s: largest DAC phase step %.5f cycle within %0d clocks of the switch, %.5f before",
           what, switch_step[k], SWITCH_STEP_SPAN, baseline);
  check(switch_step[k] <= baseline + 0.002, $sformatf(
        "%s: DAC phase step %.5f cycle at the switch, %.5f before", what, switch_step[k],
        baseline));
endtask

task automatic switch_check_residual(input string what);
  real swing;
  swing = 2.0 * RNG_DOWN_INDEX / TWO_PI;
  $display("%s: downlink against M/N times the reference %.5f to %.5f cycle at clocks %0d and %0d (ranging swing %.4f)",
           what, switch_downlink_residual.low, switch_downlink_residual.high,
           switch_residual_low_clock, switch_residual_high_clock, swing);
  check(switch_downlink_residual.high - switch_downlink_residual.low < swing + 0.01, $sformatf(
        "%s: downlink phase continuous", what));
endtask

// waits for xnco_exact to reach a level, and returns the clocks
task automatic switch_wait_exact(input logic level, input int max_clocks, output int clocks);
  clocks = 0;
  while (u_dut.xnco_exact !== level && clocks < max_clocks) begin
    @(posedge clk);
    clocks++;
  end
endtask

// ---------------------------------------------------------------------
// access clocks

// The access-phase clock of the last write to each of these words, as cycle counts them.
longint switch_chan_reset_clock = -1;
longint switch_commit_clock = -1;

always @(posedge clk) begin
  if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1) begin
    if (paddr == 13'(RBX_SYS_CHAN_RESET)) switch_chan_reset_clock = longint'(cycle);
    if (paddr[11:0] == RBX_SYS_COMMIT) switch_commit_clock = longint'(cycle);
  end
end
