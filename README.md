# Kupang-FEC

Kupang-FEC is a forward-error-correction subsystem for the baseband of a battery-powered narrowband satellite terminal, written in SystemVerilog for IHP SG13G2 at 64 MHz. It takes a whole transport block per descriptor from one of four submission rings, runs it through turbo or tail-biting convolutional encoding or decoding with LTE-style rate matching and HARQ soft combining, or through quasi-cyclic LDPC decoding with a code that software defines per job, moves all data itself over an AXI4 manager, and posts a completion entry. The turbo decoder stops iterating as soon as the block checks, and every unit runs on its own gated clock only while it has work.

```
 AXI4-Lite ──► kfec_csr ◄──► kfec_queue_sched ──► kfec_irq ──► irq_o
                                 │ strict priority, CQ credits, four tags
                                 ▼
                           kfec_desc_fetch (LDPC code tables) ──┐
                                 │ decode                       │ encode
                                 ▼                              ▼
        kfec_rate_recovery (LLR staging, HARQ combine)     kfec_tx_seg (TB CRC, segments, CB CRC)
                 │ LLR buffer, two halves of four banks         ▼
        kfec_turbo_dec (2 × kfec_siso) │ kfec_viterbi       kfec_turbo_enc │ kfec_cc_enc
        │ kfec_ldpc_dec (96 lanes, two table buffers)           │
                 ▼                                              ▼
        kfec_rx_output (CRC checks, packing)               kfec_rate_match
                 ▼                                              ▼
              kfec_dma_rd / kfec_dma_wr ◄──── AXI4 64-bit manager ────►

 Q-channel ──► kfec_power_ctrl (accept or deny, register-port close, QACTIVE); kfec_stats in kfec_csr
```

## Features

- Four descriptor queues with submission and completion rings in system memory, strict priority, in-order completion per queue, abort, bus-error handling and interrupt coalescing by count and timer.
- Per-queue statistics of jobs, code blocks, CRC failures, errors and half-iterations, 32 bits each, saturating, writable and clearable during traffic.
- Descriptor validation of every segmentation and rate-matching field before any data moves.
- Turbo encoding for K from 40 to 6,144 with the QPP interleaver and twelve tail bits, and tail-biting convolutional encoding (constraint length 7, rate 1/3) for K from 16 to 512.
- TB CRC with a run-time polynomial of up to 24 bits, code-block segmentation with filler and CRC24B.
- Rate matching with sub-block interleavers, circular buffer, four redundancy versions and a row-column channel interleaver.
- Rate recovery with saturating HARQ combining and write-back, two values per cycle wherever the banks of the LLR buffer and the staging RAM allow.
- Two lock-step radix-4 max-log-MAP engines, two trellis steps per cycle each, with windows of 32, next-iteration initialization, 10-bit modulo state metrics and 8-bit extrinsics scaled by 0.75.
- Contention-free QPP banking of the decoder memories in four banks, and early termination by CRC or by unchanged decisions.
- Log-MAP decoding per job (descriptor `flags[3]`), with a correction table of eight 3-bit entries and an index shift taken from one of four registers (`LOGMAP0` to `LOGMAP3`, chosen by `flags[5:4]`) and copied when the descriptor is read. The same engines compute both modes, and max-log mode stays bit-exact with release 1.0.
- A 64-ACS tail-biting Viterbi decoder with three passes and a traceback depth of 42.
- Layered normalized min-sum decoding of quasi-cyclic LDPC codes (opcode 4). The code comes with each job as a table in memory of up to 96 circulants of any size Z from 8 to 96 in up to 24 block columns and 4 to 12 block rows. The descriptor fetch reads and checks the table and puts it into one of two table buffers, which the job holds until its last code block has decoded. The decoder has 96 check-node lanes that take one circulant per cycle, a cyclic shifter for any Z, overlapping layers with a stall on a block column still to be written, one to eight iterations, and early termination by CRC or by a zero syndrome. It shares the queues, the DMA, the loader with its HARQ combining, the LLR buffer and the decode output with the other decoders.
- AXI4 manager with eight bursts in flight each way and byte realignment.
- AMBA Q-channel with accept and deny, a register port that closes and drains before the decision, and QACTIVE taken from the port with no clock in between. Thirteen unit clock gates (register bank, scheduler, statistics, descriptor fetch, both DMA engines, loader, turbo decoder, Viterbi decoder, LDPC decoder, decode output, transmit path, LLR buffer), a clock gate per word of every flop array, and SRAM macros with their memory enable low in every cycle without an access.

The VERSION register reads 1.1. Release 1.0 contains every feature of the requirements in RTL, with its testbenches, reference model, formal proofs and mutant table, and the scripts that take it through synthesis, unit layout, the gate-level check and the power estimate. Release 1.1 adds the first two items of the later work and the energy work of the faster decoder:

- radix-4 decoder engines with four-way banked decoder memories, and a loader that moves two values per cycle,
- the log-MAP mode with its four table registers,
- hard-decision copies in SRAM macros and a clock gate per word of every flop array,
- a power estimate that checks its gated clocks against the simulation and splits busy power by unit.

Since release 1.1, main also carries work that is not yet a release:

- the engines load both window start vectors at the metric register input, hold their log-MAP logic still in max-log mode, and pop the window LIFO from its read register, which takes the energy per block from 53.81 to 43.40 uJ,
- a power method that takes the activity of every net from a zero-delay simulation of the synthesized netlist,
- layout flow fixes (extra hold uncertainty at the SRAM clock pins during repair, rows that the power grid does not reach removed, and tracks at the LEF pitches for the engine and the Viterbi decoder), with which `kfec_turbo_mem` and `kfec_viterbi` close,
- the LDPC decoder, with its code tables, loader walk, reference model, unit testbench and top-level tests.

Neither the reworked engine nor the LDPC decoder is released. The engine (`kfec_siso`) misses its layout after two attempts, and the LDPC decoder has been neither laid out nor synthesized within the top, so its energy is not known. Those misses and every weakness we know of are listed in `doc/known_issues.rst`, which holds no data corruption and no hang.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file, with `.f` file lists (`kfec_top.f`, and `kfec_top_sva.f` for the bound checkers) |
| `dv/` | testbenches (`tb_*`), the reference model (`ref`), SRAM macro models (`models`), formal harnesses (`formal`), the coverage report (`coverage`), mutants, the floating-point models (`perf`), the QPP table taken from the specification (`tests/fixtures`), and the LDPC test codes with their generator (`tests/cases`) |
| `doc/` | specification, interface, architecture, design review, test plan, known issues |
| `syn/` | flow configuration, constraints, power grid and report scripts for the OpenROAD flow, lint waivers, elaboration script |
| `sw/` | C register header `kfec_regs.h` |

## Use

The test command is `make test`. The other targets are:

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build, waivers in `syn/lint_waivers.vlt` |
| `make test` | every testbench in `dv/tb_*`; `TB=<name>` and `TEST=<test>` narrow it |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make coverage` | the whole suite with Verilator line coverage and the cover points, merged, against 90 % of lines and branches |
| `make formal` | the SymbiYosys proofs of `dv/formal`, one verdict per task |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the tree and runs its tests |
| `make mutants-equivalence` | the eqy proofs of the mutants listed as equivalent, outside CI |
| `make float` | the floating-point 1 % frame error points of the NumPy turbo decoder in both modes, and of the NumPy layered min-sum LDPC decoder with its points 0.25 dB and 1 dB above, outside CI |
| `make synth TOP=<module> LISTS=<list>` | OpenROAD flow synthesis and timing at the slow and fast corners, as synthesized and with every fanout buffered, in `/tmp` |
| `make synth-split TOP=kfec_ldpc_dec` | cell area and flops of the LDPC decoder by part (APP memory, check messages, edge signs, layer FIFO, decision copies, code tables, cyclic shifter, check-node lanes and the rest as control) on the netlist of `make synth`, which prints it after a synthesis of `kfec_ldpc_dec`. The parts are those of the power split, and the run fails if a part holds no cell or the cells do not add up to the area the flow reports |
| `make pnr` | layout of each unit in `PNR_UNITS` from the same configuration and constraints, then the routed figures. The top is laid out unit by unit because it is far past the 40,000 cells up to which a whole layout is asked for, and most of its logic does not shrink with smaller K or E. The turbo decoder goes as its engine (`kfec_siso`) and its memories (`kfec_turbo_mem`) |
| `make gate` | the flop, latch and clock-gate models of the netlist build against the library cells in Icarus, the synthesized netlist from unknown state in Icarus, and top-level tests on the netlist in Verilator |
| `make power` | OpenSTA power at the typical corner on the synthesized top, with the activity of every pin from a zero-delay Verilator simulation of the netlist (SAIF): busy in max-log and in log-MAP mode, and idle. The run fails if a clock-gate output is not used exactly twice per enabled cycle, if a pin outside the listed constant set (`dv/power/constant_pins.txt`) has no activity, or if the annotated count is missing. It prints busy power split by unit, energy per trellis step of each engine part, and the energy per K = 6,144 block. The netlist build takes about an hour and 10 GB |
| `make power-ldpc TOP=kfec_ldpc_dec` | OpenSTA power at the typical corner on the synthesized LDPC decoder alone, because the top with it is too large to simulate as a netlist. Its netlist is replayed cycle by cycle from a trace of its ports that a recorder bound to it writes in the RTL simulation of `tb_top` from reset: busy on back-to-back N = 2,304, rate-1/2, Z = 96 code blocks at eight fixed iterations, and idle. The replay fails on any output other than recorded, and the checks of `make power` apply, with the decoder's own clock port checked against the cycles in which it ran. It prints busy power by part, the code-block interval, the energy per code block and idle power. `POWER_LDPC_SOURCE=ldpc` takes a busy trace alone from `tb_ldpc` at the lanes of a reduced decoder, and `POWER_RUNS` of `make power` takes `busy_ldpc`, the same run on the whole top, where that netlist can be simulated |
| `make power-ldpc-rtl` | the traces of `make power-ldpc` replayed into the RTL decoder, a check of the recorder and the replay without a netlist |

`.ci/run` installs what it needs and runs lint, elab, test, coverage, formal and the mutants, and prints each target's verdict. CI runs the suite once, instrumented, as `make test COVERAGE=1`, and `make coverage` takes that run's data and verdicts when they were made from the same sources and flags (otherwise it runs the suite itself). Tests start as soon as their testbench is built, longest first, and the seven channel figures of 2,000 blocks run as shards whose per-block results are merged into one figure by `dv/merge_shards.py`. The plain testbenches of the mutant table are built in the background while lint and elab run, and every mutant copy takes the objects its change leaves alone from ccache, which keeps its cache in the build folder. The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, eqy, Icarus Verilog 13, Python 3 with NumPy, and the OpenROAD flow with the IHP SG13G2 kit.

## Measured results

Each figure below was measured by the make target beside it. The paragraph after the tables says on which commit.

| figure | target | measured | make target |
|---|---|---|---|
| K = 6,144, rate 1/3, eight fixed iterations, back to back, DMA included | 52,000 cycles per block (radix-4 budget 28,000) | 25,093 cycles in the longest interval, 25,055 on average (15.7 Mbit/s at 64 MHz) | `make test TB=top TEST=fig_throughput` |
| frame error rate, 2,000 K = 512 blocks, rate 1/3, at 1.25 dB (0.25 dB above the floating-point 1 % point, taken as 1.0 dB) | 1 % | 0.05 % (1 block; 95 % interval 0.01 to 0.28 %), the same blocks as with the radix-2 engines | `make test TB=top TEST=fig_fer` |
| mean full iterations with CRC early termination, 2,000 blocks at 2.00 dB (1 dB above the same point) | 2.5 | 1.816, no block passing its CRC with wrong data, the same as with the radix-2 engines | `make test TB=top TEST=fig_et` |
| floating-point max-log-MAP 1 % frame error point, K = 512, R = 1/3, eight iterations | reference | 0.998 dB (95 % interval 0.988 to 1.008 dB) | `make float` |
| floating-point log-MAP 1 % frame error point, K = 512, R = 1/3, eight iterations, exact max*, no extrinsic scaling | reference | 0.918 dB (95 % interval 0.907 to 0.932 dB) | `make float` |
| log-MAP mode, frame error rate, 2,000 blocks with the payload and noise seeds of the max-log figure and the reset table, at 1.168 dB (0.25 dB above the floating-point log-MAP 1 % point) | 1 % | 0.35 % (7 blocks) | `make test TB=top TEST=fig_fer_logmap` |
| log-MAP mode, mean full iterations with CRC early termination, 2,000 blocks at 1.918 dB | 2.5 | 1.831, no block passing its CRC with wrong data | `make test TB=top TEST=fig_et_logmap` |
| both modes on the same 2,000 blocks at 0.998 dB, the floating-point max-log 1 % point | reported | max-log 2.15 % (43 blocks), log-MAP 0.90 % (18 blocks); 25 blocks wrong in max-log mode only, none in log-MAP mode only | `make test TB=top TEST=fig_gain` |
| turbo half-iteration at K = 6,144, drain included | 1,620 cycles in either mode | 1,566 cycles in both modes | `make test TB=turbo_dec TEST=throughput`, `make test TB=turbo_dec TEST=throughput_logmap` |
| loader alone, K = 6,144, rate 1/3, first LLR read to last HARQ write response | 24,000 cycles each | new data 17,752 cycles, combine 20,074 cycles | `make test TB=top TEST=loader_time` |
| LDPC, back to back, N = 2,304, rate 1/2, Z = 96 (79 circulants), eight fixed iterations, DMA included | 4,000 cycles per code block | new data 2,677 cycles in the longest interval (2,627 on average), combine 3,739 (3,678) | `make test TB=top TEST=fig_ldpc_throughput` |
| LDPC decoder alone, the same code, eight fixed iterations, channel copy included | 2,400 cycles | 1,468 cycles | `make test TB=ldpc TEST=throughput` |
| floating-point layered normalized min-sum 1 % frame error point, that code, eight iterations, one code block per TB with a 24-bit TB CRC | reference | 2.135 dB (95 % interval 2.126 to 2.146 dB) | `make float` |
| LDPC frame error rate, 2,000 code blocks of that code at 2.385 dB (0.25 dB above that point) | 1 % | 0.10 % (2 blocks; 95 % interval 0.03 to 0.36 %), no block passing its CRC with wrong data | `make test TB=top TEST=fig_ldpc_fer` |
| LDPC mean iterations with CRC early termination, 2,000 code blocks at 3.135 dB | 3.0, and within 0.1 of the floating-point model's 2.889 | 2.857, no block passing its CRC with wrong data. With the zero-syndrome stop the same blocks take 4.427 | `make test TB=top TEST=fig_ldpc_et` |
| line and branch coverage of the RTL, whole suite | 90 % each, every cover point hit | 99.8 % of lines (5,428 of 5,439), 99.6 % of branches (2,645 of 2,655), every cover point hit, LDPC ones included | `make coverage` |
| mutants | 30 rows, each killed or proved equivalent, at most two waived, and the rows added for later units | 42 rows: 39 killed, 2 proved equivalent with eqy, 1 waived (`tx-03`). The four log-MAP rows and the eight LDPC rows are killed | `make mutants`, `make mutants-equivalence` |
| formal | every task proved or bounded at its stated depth | 11 full proofs, 8 bounded tasks (depths 12 to 40), 9 cover tasks reached | `make formal` |
| units alone after synthesis, 15.6 ns clock, setup with every fanout buffered | no negative slack | `kfec_siso` +5.76 ns slow and +6.13 ns fast (94,854 cells, 6,130 flops), with its forward loop at 9.67 ns and its backward loop at 9.60 ns against the 10.4 ns guide, commit 1227fc5. `kfec_ldpc_dec` +6.07 ns slow and +6.16 ns fast (386,064 cells, 73,671 flops, 3 SRAM macros, 7.28 mm²), hold -0.36 ns slow before clock-tree synthesis on flop-to-SRAM-input paths, commit fae9d21. `kfec_turbo_dec` +5.53 ns slow and +6.18 ns fast at commit bca3ea3 (215,793 cells in 4.09 mm²), before the engine rework. The other units have routed figures in the layout table | `make synth TOP=<unit> LISTS=<list>` |
| whole top after synthesis, 15.6 ns clock | no negative slack at either corner | at commit 31bd2b6, with the reworked engines and before the LDPC decoder: 425,397 cells with 79 SRAM macros and 31,627 flops, 12.89 mm², setup +3.01 ns slow (from the AXI write-address ready input) and +6.13 ns fast with every fanout buffered. The top with the LDPC decoder has not been synthesized | `make synth TOP=kfec_top LISTS=kfec_top` |
| gate-level check of the synthesized top | decode and encode end to end, control outputs known after reset from X | on the netlist of commit 31bd2b6 (425,397 cells, the reworked engines, no LDPC decoder), run with no layout beside it: `tb_cells`, `tb_gate` from X, and `gate_jobs`, `smoke`, `turbo_dec` and `cc_dec` of `tb_top` on the netlist pass, after a netlist build of 427 s. Not run on a design with the LDPC decoder | `make gate` |
| layout, unit by unit, 15.6 ns clock | every net routed, no router DRC violation, no negative slack at either corner | `kfec_irq`, `kfec_desc_fetch`, `kfec_power_ctrl`, `kfec_queue_sched`, `kfec_rx_output`, `kfec_csr`, `kfec_tx_path`, `kfec_dma_rd`, `kfec_dma_wr`, `kfec_llr_buf`, `kfec_turbo_mem` and `kfec_viterbi` pass. `kfec_siso` is a miss after two attempts, stopped in detailed routing with its recursion loops at -0.019 ns after global routing at best. `kfec_rate_recovery` missed hold by 0.054 ns at release 1.1, and a third attempt was stopped in detailed routing. `kfec_ldpc_dec` has not been laid out. Figures in the table below and in `doc/known_issues.rst` | `make pnr` |
| CI, `.ci/run` on a clean clone with an empty `HOME` | about half an hour, within the two-hour limit | 332 tests passed, every target passed. Five of the eight cores (`taskset`), commit e63a09c, beside a layout on the other cores: 3,065 s (lint 161 s, elab 64 s, test 2,230 s, coverage 18 s, formal 217 s, mutants 372 s) | `.ci/run` |
| idle power, one queue enabled and empty, typical corner, netlist of commit 31bd2b6 | under 5 % of busy | idle 1.033 mW, busy 111.0 mW on back-to-back K = 6,144 decodes in max-log mode: 0.93 %, before layout (no clock tree or wire load) | `make power` |
| energy of one K = 6,144 block, eight fixed iterations (busy power times the block interval of the same simulation), max-log mode, netlist of commit 31bd2b6 | no higher than release 1.0 by the same method (74.24 uJ) | 43.40 uJ (111.02 mW, 25,058 cycles): met | `make power` |
| the same in log-MAP mode with the reset table | reported | 47.96 uJ (122.70 mW) | `make power` |
| energy per LDPC code block | reported | not measured, because the top with the LDPC decoder has not been synthesized | `make power` |

Busy power by unit (`make power`), in mW, each design measured from its own commit's netlist with the same method: activity of every pin from a zero-delay simulation of the synthesized top over 100,000 cycles of back-to-back K = 6,144 decodes at eight iterations, every clock-gate output checked against its enabled cycles, typical corner, no clock tree or wire load. These figures replace those of the earlier method, which propagated the activity of unnamed nets in OpenSTA and read the engines far higher (268.8 mW against 78.2 mW for commit 5f66847).

| unit | release 1.0 | radix-4, before log-MAP | release 1.1, max-log mode | commit 31bd2b6, max-log mode | commit 31bd2b6, log-MAP mode |
|---|---|---|---|---|---|
| turbo decoder engines | 49.32 | 96.10 | 78.17 | 51.67 | 63.36 |
| turbo memories | 13.00 | 65.45 | 17.38 | 17.39 | 17.38 |
| LLR buffer | 9.87 | 14.72 | 14.72 | 14.72 | 14.72 |
| loader | 10.89 | 14.50 | 14.77 | 14.78 | 14.78 |
| unit clock gates | 2.31 | 8.47 | 3.02 | 2.95 | 2.95 |
| turbo decoder control | 2.15 | 2.68 | 2.78 | 2.78 | 2.78 |
| DMA read and write | 3.49 | 3.38 | 3.38 | 3.38 | 3.38 |
| descriptor fetch | 2.25 | 1.57 | 1.62 | 1.62 | 1.62 |
| rest | 2.05 | 1.74 | 1.74 | 1.74 | 1.74 |
| busy power | 95.33 | 208.59 | 137.57 | 111.02 | 122.70 |
| block interval, cycles | 49,922.5 | 25,072.5 | 25,072.5 | 25,058.0 | 25,058.0 |
| energy per block | 74.24 uJ | 81.58 uJ | 53.81 uJ | 43.40 uJ | 47.96 uJ |

Energy per trellis step of one engine (`make power`), in pJ: the part's power per engine times the block interval over the 49,152 steps an engine takes per block (16 half-iterations of 3,072 steps). The limit of each part is its radix-2 value. The engine limit is the budget power (release 1.0's 74.24 uJ over the block interval of commit 31bd2b6, 189.92 mW) less everything outside the engines (59.35 mW), so 130.57 mW for both engines or 519.3 pJ per step of one. The sum of the part limits, 390.70 pJ, is inside it.

| part | release 1.0 (limit) | radix-4, before log-MAP | release 1.1, max-log mode | commit 31bd2b6, max-log mode | commit 31bd2b6, log-MAP mode |
|---|---|---|---|---|---|
| forward | 17.42 | 26.35 | 36.20 | 32.77 | 46.39 |
| backward | 26.25 | 27.85 | 35.00 | 29.59 | 38.53 |
| output | 72.24 | 74.67 | 97.16 | 92.00 | 116.07 |
| window LIFO | 254.58 | 243.43 | 133.17 | 46.68 | 46.50 |
| NII and engine control | 20.22 | 10.05 | 9.47 | 4.44 | 4.45 |
| engine | 390.70 | 382.35 | 311.00 | 205.47 | 251.94 |

Release 1.0 is commit 30adf2c, the radix-4 column is commit 44e95f3, the radix-4 decoder before its energy work and before the log-MAP mode, and release 1.1 is commit 5f66847. Commit 31bd2b6 has the reworked engines (window start vectors loaded at the register input, log-MAP logic held still in max-log mode, beta registered as it leaves the recursion, bit-reversed LIFO addresses, LIFO popped from its read register) and no LDPC decoder, whose top has not been synthesized. Its engine RTL is the same as on main. In max-log mode the engines draw 51.67 mW, well below the 96.10 mW of commit 44e95f3, and the whole engine spends 205.47 pJ per step against its limit of 519.3 pJ. The forward, backward and output parts still spend more per step than their radix-2 limits, a miss after two attempts listed in `doc/known_issues.rst`.

Unit layouts (`make pnr`), routed figures at the slow and fast corners:

| unit | nets | cell area | setup slow / fast | hold slow / fast | result |
|---|---|---|---|---|---|
| `kfec_irq` | 1,920 | not recorded | +8.27 / +9.90 ns | +0.44 / +0.19 ns | closed |
| `kfec_desc_fetch` | 6,132 | not recorded | +7.45 / +9.58 ns | +0.47 / +0.17 ns | closed, before the LDPC code tables |
| `kfec_power_ctrl` | 75 | not recorded | +5.93 / +6.11 ns | +0.49 / +0.20 ns | closed |
| `kfec_queue_sched` | 10,745 | not recorded | +2.64 / +5.07 ns | +0.30 / +0.19 ns | closed |
| `kfec_rx_output` | 5,555 | 74,708 um² | +2.15 / +5.42 ns | +0.46 / +0.16 ns | closed, before the LDPC source |
| `kfec_csr` | 11,580 | 177,238 um² | +2.76 / +4.87 ns | +0.23 / +0.19 ns | closed |
| `kfec_tx_path` | 21,222 | 357,600 um² and 5 macros | +2.98 / +9.01 ns | +0.058 / +0.026 ns | closed |
| `kfec_dma_rd` | 25,325 | 409,523 um² and 2 macros | +3.83 / +8.20 ns | +0.37 / +0.19 ns | closed |
| `kfec_dma_wr` | 22,103 | 358,402 um² and 2 macros | +2.50 / +4.79 ns | +0.107 / +0.066 ns | closed |
| `kfec_llr_buf` | 14,309 | 159,734 um² and 48 macros | +3.27 / +5.04 ns | +0.254 / +0.194 ns | closed |
| `kfec_viterbi` | 25,157 | 345,004 um² and 2 macros | +3.100 / +4.954 ns | +0.460 / +0.190 ns | closed (commit ec9709f), with the hold guard at the SRAM clock pins and tracks at the LEF pitches |
| `kfec_turbo_mem` | 10,372 | 126,190 um² and 18 macros | +1.219 / +4.163 ns | +0.470 / +0.193 ns | closed, with the rows that the power grid does not reach removed |
| `kfec_rate_recovery` | 30,065 | 431,655 um² and 2 macros | +0.492 / +3.968 ns | -0.054 / -0.005 ns | miss after two attempts at release 1.1, before the LDPC walk: routed with no violation, hold missed into a staging macro's address. A third attempt with the hold guard was stopped in detailed routing |
| `kfec_siso` | about 60,000 cells after placement | | -0.019 ns slow after global routing | | miss after two attempts on the engine of commit 1227fc5: detailed routing stopped at 24,369 violations, mostly Metal2 shorts |
| `kfec_ldpc_dec` | | | | | not laid out, about 386,000 cells after synthesis |

The six CI targets ran on a clean clone of commit e63a09c. After it, besides documents, two commits pass the HARQ write-back queue's size down as a parameter of the same value and keep the cover monitor's expected table reads as one record each. For those we ran lint and elab of the receive path and five top-level tests, whose LDPC cover counts and loader figure match the CI run, not the whole CI. The power figures and the synthesis of the whole top come from the netlist of commit 31bd2b6, which has the engine RTL of main and no LDPC decoder. The engine synthesis is that of commit 1227fc5, whose engine RTL main keeps, and the synthesis of `kfec_ldpc_dec` that of commit fae9d21, whose decoder RTL main keeps. The simulated figures of the table above come from `make test` on the commit of the CI run. Each layout row names its commit or release, and the routed figures of units whose RTL has changed since say so. The gate-level check ran on the same netlist as the power figures. The layout is not closed, see `doc/known_issues.rst`. The decoding figures are also checked bit for bit against the reference model in every block.
