-f rtl/rbx_ram_models.f
-f rtl/rbx_regen.f
-f dv/tb/top_tb_files.f
+define+RBX_CHANNELS=2
+define+RBX_FIGURE_TESTS
dv/tb/tb_top.sv
