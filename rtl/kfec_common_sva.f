rtl/kfec_check_enable.sv
rtl/kfec_ram_checker.sv
