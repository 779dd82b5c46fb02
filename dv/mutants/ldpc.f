rtl/kfec_ldpc_shift.sv
rtl/kfec_ldpc_ram.sv
rtl/kfec_ldpc_table.sv
rtl/kfec_ldpc_chan.sv
rtl/kfec_ldpc_sched.sv
rtl/kfec_ldpc_cnu.sv
rtl/kfec_ldpc_hd.sv
rtl/kfec_ldpc_crc_chk.sv
rtl/kfec_ldpc_ctrl.sv
rtl/kfec_ldpc_dec.sv
