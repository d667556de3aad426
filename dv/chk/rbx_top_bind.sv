// Checkers on the fixed internal wires of rbx_top
bind rbx_top rbx_turnaround_chk u_turnaround_chk (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .cpll_phase(cpll_phase),
    .xnco_phase(xnco_phase),
    .xnco_rem  (xnco_rem),
    .xnco_m    (xnco_m),
    .xnco_n    (xnco_n),
    .xnco_exact(xnco_exact)
);

bind rbx_top rbx_sat_chk u_sat_chk (
    .clk         (clk),
    .rst_n       (core_rst_n),
    .cpll_lock   (rx0_cpll_lock),
    .ddc_evt_sat (ddc_evt_sat),
    .agc_evt_sat (agc_evt_sat),
    .cpll_evt_sat(cpll_evt_sat)
);

// channel 1, whose signals are zero with one channel
bind rbx_top rbx_sat_chk u_sat1_chk (
    .clk         (clk),
    .rst_n       (core_rst_n),
    .cpll_lock   (rx1_cpll_lock),
    .ddc_evt_sat (evt1[RBX_FLAG_DDC_SAT]),
    .agc_evt_sat (evt1[RBX_FLAG_AGC_SAT]),
    .cpll_evt_sat(evt1[RBX_FLAG_CPLL_SAT])
);

bind rbx_top rbx_rgen_chk #(
    .LAT(RBX_RGEN_LAT)
) u_rgen_chk (
    .clk            (clk),
    .rst_n          (core_rst_n),
    .rgen_en        (rgen_cfg_committed[32*RBX_RGEN_W_CTRL+RBX_RGEN_CTRL_EN]),
    .rdll_code_lock (rdll_code_lock),
    .rdll_chip_count(rdll_chip_count),
    .rgen_chip_count(rgen_chip_count),
    .cfg_ack        (rgen_cfg_ack),
    .rng_enable     (rng_enable),
    .rng_data       (rng_data)
);

bind rbx_tcd rbx_tcd_chk u_tcd_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .hold        (hold),
    .cfg_reload  (cfg_reload),
    .cfg_pending (cfg_pending),
    .cfg_ack     (cfg_ack),
    .active_en   (tcd_en_bit),
    .shadow_en   (cfg_shadow[0]),
    .range_err   (tcd_range_err),
    .sym_start   (tcd_sym_start),
    .run         (tcd_run),
    .bit_lock    (tcd_bit_lock),
    .soft_valid  (tcd_soft_valid),
    .fifo_count  (tcd_fifo_count),
    .tc_tdata    (tc_tdata),
    .tc_tvalid   (tc_tvalid),
    .tc_tready   (tc_tready),
    .tc_bit      (tc_bit),
    .tc_clk      (tc_clk),
    .tc_lock     (tc_lock),
    .evt_lock    (evt_lock),
    .evt_loss    (evt_loss),
    .evt_fifo_ovf(evt_fifo_ovf),
    .evt_sat     (evt_sat),
    .sc_feeding  (u_costas.u_loop.loop_feeding),
    .sym_feeding (u_dttl.u_loop.loop_feeding),
    .sym_waits   (u_dttl.u_loop.loop_pend_q)
);

bind rbx_meas rbx_meas_chk #(
    .NSTAT(NSTAT)
) u_meas_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .stat_data  (stat_data),
    .evt_latch  (evt_latch),
    .evt_overrun(evt_overrun)
);

// symbol word in use of each channel's demodulator, for the serial checkers
bind rbx_tcd rbx_tc_word_tap #(
    .NSTAT(NSTAT)
) u_sym_tap (
    .clk      (clk),
    .stat_data(stat_data)
);

// serial and stream outputs of each channel, at the ports
bind rbx_top rbx_tc_serial_chk #(
    .CHANNEL(0)
) u_tc_serial_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .presetn  (presetn),
    .paddr    (paddr),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .pwdata   (pwdata),
    .pstrb    (pstrb),
    .pready   (pready),
    .pslverr  (pslverr),
    .tc_tdata (tc_tdata),
    .tc_tvalid(tc_tvalid),
    .tc_tready(tc_tready),
    .tc_bit   (tc_bit),
    .tc_clk   (tc_clk),
    .tc_lock  (tc_lock)
);

bind rbx_top rbx_tc_serial_chk #(
    .CHANNEL(1)
) u_tc1_serial_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .presetn  (presetn),
    .paddr    (paddr),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .pwdata   (pwdata),
    .pstrb    (pstrb),
    .pready   (pready),
    .pslverr  (pslverr),
    .tc_tdata (tc1_tdata),
    .tc_tvalid(tc1_tvalid),
    .tc_tready(tc1_tready),
    .tc_bit   (tc1_bit),
    .tc_clk   (tc1_clk),
    .tc_lock  (tc1_lock)
);

bind rbx_regs_group rbx_stat_reset_chk #(
    .NSTAT     (NSTAT),
    .STAT_RESET(STAT_RESET),
    .PRESENT   (PRESENT)
) u_stat_reset_chk (
    .clk      (clk),
    .stat_live(stat_live),
    .stat_data(stat_data)
);

bind rbx_top rbx_live_chk u_live_chk (
    .clk       (clk),
    .core_rst_n(core_rst_n),
    .core_live (core_live),
    .chan_reset(chan_reset),
    .chan_live (chan_live)
);
