dv/models/sram_model.sv
dv/models/sram_macros.sv
