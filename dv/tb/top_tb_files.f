-f dv/tb/top_tb_models.f
dv/chk/rbx_cordic_chk.sv
dv/chk/rbx_tcd_chk.sv
dv/chk/rbx_meas_chk.sv
dv/chk/rbx_tc_word_tap.sv
dv/chk/rbx_tc_serial_chk.sv
dv/chk/rbx_stat_reset_chk.sv
dv/chk/rbx_live_chk.sv
dv/chk/rbx_top_bind.sv
+define+RBX_TC_SERIAL_CHK
dv/chk/rbx_ref_chk.sv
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
