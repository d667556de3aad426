-f rtl/rbx_ram_models.f
-f rtl/rbx_cmdrx.f
-f dv/tb/top_tb_files.f
dv/gate/rbx_gate_tests.sv
+define+RBX_BUILD=2
+define+RBX_CHANNELS=2
+define+RBX_DUAL_TESTS
+define+RBX_GATE_RTL
dv/tb/tb_top.sv
