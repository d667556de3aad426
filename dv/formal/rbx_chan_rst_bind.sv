// The channel reset flop's properties, bound for simulation
bind rbx_chan_rst rbx_chan_rst_props u_chan_rst_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .hold       (hold),
    .chan_rst_n (chan_rst_n),
    .chan_held  (chan_held),
    .chan_reload(chan_reload)
);
