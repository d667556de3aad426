+incdir+rtl/include
+incdir+dv/tb
rtl/common/rbx_mul.v
rtl/common/rbx_cfg_active.v
rtl/common/rbx_sincos_table.v
rtl/common/rbx_sincos.v
rtl/units/rbx_dlmod_tm.v
rtl/units/rbx_dlmod.v
dv/unit/dlmod/tb_dlmod_model.sv
dv/unit/dlmod/tb_dlmod_sfdr.sv
