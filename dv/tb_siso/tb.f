-f rtl/kfec_turbo_dec.f
-f rtl/kfec_turbo_dec_sva.f
-f dv/models/models.f
-f dv/ref/ref.f
dv/tb_siso/tb_siso_pkg.sv
dv/tb_siso/tb_siso.sv
