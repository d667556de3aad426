// Checkers bound to the register file.
bind rbx_regs rbx_apb_chk #(
    .AW(13),
    .DW(32)
) u_apb_chk (
    .clk(clk),
    .apb_rst_n(apb_rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr)
);

bind rbx_regs_group rbx_regs_chk #(
    .NCFG(NCFG)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .core_rst_n(core_live),
    .commit_set(commit_set),
    .wr_en(wr_en),
    .cfg_shadow(cfg_shadow),
    .cfg_committed(cfg_committed),
    .cfg_pending(cfg_pending),
    .cfg_ack(cfg_ack)
);
