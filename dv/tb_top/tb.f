-f rtl/kfec_top.f
-f rtl/kfec_top_sva.f
-f dv/models/models.f
-f dv/ref/ref.f
+incdir+dv/tb_top
dv/tb_top/kfec_tb_pkg.sv
dv/tb_top/kfec_sys_if.sv
dv/tb_top/kfec_axi_if.sv
dv/tb_top/kfec_axil_if.sv
dv/tb_top/kfec_axi_checker.sv
dv/tb_top/kfec_axil_checker.sv
dv/tb_top/kfec_qchannel_checker.sv
dv/tb_top/kfec_tb_cover.sv
dv/tb_top/tb_top.sv
