-f rtl/rbx_ram_models.f
-f rtl/rbx_core.f
-f dv/tb/top_tb_models.f
dv/gate/rbx_gate_known_chk.sv
dv/gate/rbx_top_gate.sv
dv/gate/rbx_gate_tests.sv
+define+RBX_BUILD=2
+define+RBX_CHANNELS=2
+define+RBX_DUAL_TESTS
dv/tb/tb_top.sv
