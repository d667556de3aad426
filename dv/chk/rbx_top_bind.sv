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
    .cpll_lock   (cpll_lock),
    .ddc_evt_sat (ddc_evt_sat),
    .agc_evt_sat (agc_evt_sat),
    .cpll_evt_sat(cpll_evt_sat)
);
