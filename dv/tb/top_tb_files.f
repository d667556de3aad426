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
dv/chk/rbx_cordic_chk.sv
dv/chk/rbx_tcd_chk.sv
dv/chk/rbx_meas_chk.sv
dv/chk/rbx_top_bind.sv
dv/formal/rbx_tcd_out_props.sv
dv/formal/rbx_tcd_out_bind.sv
dv/chk/rbx_apb_chk.sv
dv/chk/rbx_cpll_chk.sv
dv/chk/rbx_cpll_trig_chk.sv
dv/unit/ddc/rbx_ddc_chk.sv
dv/unit/agc/rbx_agc_chk.sv
dv/unit/acq/rbx_acq_chk.sv
dv/unit/acq/rbx_acq_bind.sv
dv/unit/regs/rbx_regs_chk.sv
dv/unit/regs/rbx_regs_bind.sv
