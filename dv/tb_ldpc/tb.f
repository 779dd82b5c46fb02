-f rtl/kfec_turbo_dec.f
-f rtl/kfec_turbo_dec_sva.f
-f rtl/kfec_ldpc_dec.f
-f rtl/kfec_ldpc_dec_sva.f
-f dv/models/models.f
+incdir+dv/tb_top
+incdir+dv/tb_ldpc
-f dv/ref/ref.f
dv/tb_ldpc/tb_ldpc_if.sv
dv/tb_ldpc/tb_ldpc_pkg.sv
dv/tb_ldpc/tb_ldpc.sv
