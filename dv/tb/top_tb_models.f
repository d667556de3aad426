// Testbench models and the checkers that the gate-level lists share
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests/top
dv/tb/rbx_uplink_gen.sv
dv/tb/rbx_apb_bfm.sv
dv/tb/rbx_adc_model.sv
dv/tb/rbx_dac_monitor.sv
dv/tb/rbx_tm_source.sv
dv/tb/rbx_tc_sink.sv
dv/tb/rbx_pps_model.sv
dv/tb/rbx_ref_model.sv
dv/chk/rbx_turnaround_chk.sv
dv/chk/rbx_sat_chk.sv
dv/chk/rbx_rgen_chk.sv
