-f rtl/rbx_ram_models.f
-f rtl/rbx_transp.f
-f dv/tb/top_tb_files.f
+define+RBX_BUILD=1
+define+RBX_CHANNELS=2
+define+RBX_SWITCH_TRANSP_TESTS
dv/tb/tb_top.sv
