-f rtl/kfec_common.f
-f rtl/kfec_common_sva.f
-f dv/models/models.f
dv/tb_wrappers/ram_harness_pkg.sv
dv/tb_wrappers/ram_gate_monitor.sv
dv/tb_wrappers/ram_2p_harness.sv
dv/tb_wrappers/ram_1p_harness.sv
dv/tb_wrappers/cells_harness.sv
dv/tb_wrappers/tb_wrappers.sv
