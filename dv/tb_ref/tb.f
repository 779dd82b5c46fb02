-f dv/ref/ref.f
+incdir+dv/tb_ref
dv/tb_ref/tb_ref.sv
