// The output-stage proof's properties, bound for simulation
bind rbx_tcd_out rbx_tcd_out_props #(
    .COUNT_W($clog2(FIFO_DEPTH + 1))
) u_out_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_en     (out_en),
    .count_clear(count_clear),
    .bit_lock   (bit_lock),
    .soft_valid (soft_valid),
    .tc_tdata   (tc_tdata),
    .tc_tvalid  (tc_tvalid),
    .tc_tready  (tc_tready),
    .fifo_count (fifo_count),
    .bit_count  (bit_count),
    .drop_count (drop_count)
);
