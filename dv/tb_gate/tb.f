-f rtl/kfec_top.f
-f rtl/kfec_top_sva.f
-f dv/models/models.f
dv/tb_gate/tb_gate.sv
