// The reference selection proof's properties, bound for simulation
bind rbx_refsel rbx_refsel_props u_refsel_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_shadow   (cfg_shadow[31:0]),
    .cfg_committed(cfg_committed[31:0]),
    .cfg_reload   (cfg_reload),
    .cfg_ack      (cfg_ack),
    .lock0        (lock0),
    .lock1        (lock1),
    .ref_sel      (ref_sel),
    .ref_change   (ref_change),
    .evt_change   (evt_change),
    .stat_data    (stat_data[63:0])
);
