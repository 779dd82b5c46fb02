rtl/kfec_pkg.sv
rtl/kfec_ram_1p.sv
rtl/kfec_ram_2p.sv
rtl/kfec_clock_gate.sv
rtl/kfec_unit_clock.sv
rtl/kfec_sync.sv
rtl/kfec_reset_sync.sv
