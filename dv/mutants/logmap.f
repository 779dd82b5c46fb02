rtl/kfec_siso.sv
rtl/kfec_siso_fwd.sv
rtl/kfec_siso_bwd.sv
rtl/kfec_siso_llr.sv
rtl/kfec_siso_win.sv
