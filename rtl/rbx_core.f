+incdir+rtl/include
rtl/common/rbx_sync.v
rtl/common/rbx_rst_ctrl.v
rtl/common/rbx_chan_rst.v
rtl/common/rbx_mul.v
rtl/common/rbx_divu.v
rtl/common/rbx_fifo.v
rtl/common/rbx_ram_sp.v
rtl/common/rbx_sincos_table.v
rtl/common/rbx_sincos.v
rtl/common/rbx_cfg_active.v
rtl/common/rbx_cordic.v
rtl/common/rbx_strobe.v
rtl/units/rbx_regs_group.v
rtl/units/rbx_regs.v
rtl/units/rbx_ddc_cic.v
rtl/units/rbx_ddc_hb_rom.v
rtl/units/rbx_ddc_hb.v
rtl/units/rbx_ddc.v
rtl/units/rbx_agc_log2_rom.v
rtl/units/rbx_agc_exp2_rom.v
rtl/units/rbx_agc_detector.v
rtl/units/rbx_agc_loop.v
rtl/units/rbx_agc_sign.v
rtl/units/rbx_agc.v
rtl/units/rbx_acq_twiddle.v
rtl/units/rbx_acq_fft.v
rtl/units/rbx_acq_peak.v
rtl/units/rbx_acq.v
rtl/units/rbx_cpll_det.v
rtl/units/rbx_cpll_filt.v
rtl/units/rbx_cpll_fldet.v
rtl/units/rbx_cpll_lockdet.v
rtl/units/rbx_cpll_nco.v
rtl/units/rbx_cpll_seq.v
rtl/units/rbx_cpll_wipe.v
rtl/units/rbx_cpll.v
rtl/units/rbx_tcd_loop.v
rtl/units/rbx_tcd_mix.v
rtl/units/rbx_tcd_costas.v
rtl/units/rbx_tcd_dttl.v
rtl/units/rbx_tcd_lock.v
rtl/units/rbx_tcd_out.v
rtl/units/rbx_tcd.v
rtl/units/rbx_rx.v
rtl/units/rbx_meas.v
rtl/units/rbx_refsel.v
