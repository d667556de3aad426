// The channel-reset proof's properties of the telecommand outputs, bound for simulation
bind rbx_tcd_out rbx_tcd_hold_props u_hold_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .hold       (hold),
    .out_en     (out_en),
    .bit_lock   (bit_lock),
    .soft_valid (soft_valid),
    .soft_sign  (soft_bit[5]),
    .sym_half   (sym_half),
    .sym_nominal(sym_nominal),
    .tc_tdata   (tc_tdata),
    .tc_tvalid  (tc_tvalid),
    .tc_tready  (tc_tready),
    .tc_bit     (tc_bit),
    .tc_clk     (tc_clk)
);
