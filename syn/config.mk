export DESIGN_NAME = $(KFEC_TOP)
export PLATFORM = ihp-sg13g2

export VERILOG_FILES = $(KFEC_FILES)
export VERILOG_INCLUDE_DIRS = $(KFEC_INCLUDE_DIRS)
export VERILOG_TOP_PARAMS = $(KFEC_TOP_PARAMS)
export SDC_FILE = $(KFEC_ROOT)/syn/constraint.sdc
# Empty port shares leave the constraints' 0.30 of the period on every port.
export KFEC_INPUT_SHARE =
export KFEC_OUTPUT_SHARE =

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Every engine unit keeps its own mode register, see the script.
export SYNTH_CANONICALIZE_TCL = $(KFEC_ROOT)/syn/keep_modes.tcl
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
# Extra hold margin for the repair of paths into SRAM inputs
export PRE_CTS_TCL = $(KFEC_ROOT)/syn/hold_guard.tcl

# Under the unit hold budget most inputs need hold delay, and a unit with many ports
# and few cells behind them needs more hold buffers than the flow's default limit of a
# fifth of its cells. The first layouts of the turbo decoder's memories (about a
# thousand SRAM inputs straight from ports) and of its iteration control stopped in
# clock-tree repair at that limit. A run that stays below it is not changed.
export KFEC_HOLD_BUFFER_PERCENT = 100

# The LLR buffer's request inputs reach the SRAM enables and addresses through its half
# select. Its first layout under the unit hold budget missed setup by 0.589 ns at the
# slow corner on such a path, which held 4.6 ns of hold delay cells put in at the fast
# corner, so this unit repairs hold with smaller margins. Its routed hold figures are
# still taken against the project SDC.
export KFEC_SRAM_HOLD_GUARD =
ifneq ($(filter kfec_llr_buf,$(KFEC_TOP)),)
export KFEC_SRAM_HOLD_GUARD = 0.25
export HOLD_SLACK_MARGIN = 0.1
endif

# LDPC SHIFTER
# The cyclic shifter is combinational and is laid out alone at 96 lanes, with its
# ports timed for its share of the decoder's cycle. OpenSTA on the netlist of make
# synth TOP=kfec_ldpc_dec LISTS=kfec_ldpc_dec PARAMS=MAX_Z=16 at the slow corner gives
# up to 2.98 ns from the clock edge to a shifter input (the amount of the shift into
# the decision copies, Z minus a registered shift), and up to 0.70 ns from a shifter
# output through the lane mask and load enable to the setup of its flop. That logic
# is flops, one 7-bit subtraction and gates per lane, and the fanout into the lanes
# is buffered inside the unit, so neither side grows with the lane count. Each share
# is rounded up to 0.05 of the period (3.12 and 0.78 ns).
ifneq ($(filter kfec_ldpc_shift,$(KFEC_TOP)),)
export KFEC_INPUT_SHARE = 0.20
export KFEC_OUTPUT_SHARE = 0.05
endif

# SRAM MACROS
# KFEC_MACROS names the macros that the elaborated design instantiates.
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export ADDITIONAL_LEFS = $(foreach macro,$(KFEC_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(KFEC_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(KFEC_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(KFEC_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(KFEC_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# FLOORPLAN
# The power ring needs 20 um between core and die edge.
export CORE_UTILIZATION ?= 40
export CORE_MARGIN = 20
export PLACE_DENSITY ?= 0.60

# The Viterbi butterfly wiring did not converge in detailed routing at the default
# density, so that unit is spread over a larger core. The radix-4 engine failed the same
# way at both densities, on the platform's vertical tracks rather than congestion, and
# its recursion loops need short wires, so it and its sub-units take a core between the
# two.
ifneq ($(filter kfec_viterbi,$(KFEC_TOP)),)
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.42
endif
ifneq ($(filter kfec_siso%,$(KFEC_TOP)),)
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55
endif
# The LDPC decoder at reduced lanes reads a word of every block column through wide
# selects into the lanes and the shifter, so it gets the engine's spread as well.
ifneq ($(filter kfec_ldpc_dec,$(KFEC_TOP)),)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
endif
# The 96-lane cyclic shifter is a crossbar of 96 selects per bit: the first attempt at
# the default density was still at 21,000 violations at the end of its first detailed
# routing pass, so it gets the Viterbi decoder's spread. The loader with the LDPC walk
# left 18,564 violations after two passes at the default density and takes the engine's.
ifneq ($(filter kfec_ldpc_shift,$(KFEC_TOP)),)
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.42
endif
ifneq ($(filter kfec_rate_recovery,$(KFEC_TOP)),)
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55
endif
# Units laid out since the Viterbi decoder route on tracks at the tech LEF pitches.
# The platform puts the vertical tracks 0.42 um apart, off the 0.48 um site grid,
# which leaves over half of all pin vias between two Metal2 tracks, too close to a
# wire on either.
ifneq ($(filter kfec_viterbi kfec_siso% kfec_ldpc% kfec_rate_recovery kfec_desc_fetch kfec_rx_output \
	kfec_iter_ctrl kfec_turbo_crc_chk kfec_turbo_fetch kfec_turbo_tail,$(KFEC_TOP)),)
export MAKE_TRACKS = $(KFEC_ROOT)/syn/make_tracks.tcl
endif
# Wide channels along the long macro edges, where all of a macro's signal pins leave
export MACRO_PLACE_HALO = 40 60
export PDN_TCL = $(KFEC_ROOT)/syn/pdn.tcl

# ROUTING LAYERS
# The global router closes its top layer over macros obstructing the one below (Metal4)
export MAX_ROUTING_LAYER = $(if $(strip $(KFEC_MACROS)),TopMetal1,Metal5)

# LAYOUT
# Decap cells break rule M1.b of the KLayout deck, so only fill cells are used.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export TNS_END_PERCENT = 100
