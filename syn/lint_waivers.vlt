`verilator_config

// Package constants serve every unit, so a build of only some units leaves some unused.
lint_off -rule UNUSEDPARAM -file "*rtl/kfec_pkg.sv"

// The write port of a two-port macro never reads, so its data output is left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/kfec_ram_2p.sv" -match "*'A_DOUT'*"

// Simulation models of the SRAM macros are not part of the design and only define the macros for the linted wrappers.
lint_off -file "*dv/models/*"

// The per-client busy flags of the two DMA engines are read only by the bound clock-gate
// checkers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/kfec_top.sv" -match "*'dma_rd_client_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/kfec_top.sv" -match "*'dma_wr_client_busy'*"

// Checker properties are disabled on the reset level, which Verilator counts as a synchronous use of the reset net.
lint_off -rule SYNCASYNCNET -file "*rtl/kfec_*_checker.sv"

// A checker that checks from the first clock edge leaves the reset window of its check enable open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/kfec_*_checker.sv" -match "*'started_o'*"
