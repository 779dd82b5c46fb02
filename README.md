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

- Four descriptor queues with submission and completion rings in system memory, strict priority, in-order completion per queue, abort, bus-error handling and interrupt coalescing by count and timer, with `CQ_DONE` also set by the entry that fills the CQ.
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
- AMBA Q-channel with accept and deny, a register port that closes and drains before the decision, and QACTIVE taken from the port with no clock in between. Thirteen unit clock gates (register bank, scheduler, statistics, descriptor fetch, both DMA engines, loader, turbo decoder, Viterbi decoder, LDPC decoder, decode output, transmit path, LLR buffer), a clock gate per word of every flop array (per four words in the LDPC code-table buffers), and SRAM macros with their memory enable low in every cycle without an access.

The VERSION register reads 1.2. Release 1.0 contains every feature of the requirements in RTL, with its testbenches, reference model, formal proofs and mutant table, and the scripts that take it through synthesis, unit layout, the gate-level check and the power estimate. Release 1.1 adds the first two items of the later work and the energy work of the faster decoder:

- radix-4 decoder engines with four-way banked decoder memories, and a loader that moves two values per cycle,
- the log-MAP mode with its four table registers,
- hard-decision copies in SRAM macros and a clock gate per word of every flop array,
- a power estimate that checks its gated clocks against the simulation and splits busy power by unit.

Release 1.2 is the commit that raises VERSION to 1.2. It adds:

- the engines load both window start vectors at the metric register input, hold their log-MAP logic still in max-log mode, and pop the window LIFO from its read register, which took the energy per block from 53.81 to 43.40 uJ before the engine's split into units,
- the engine built from four units that are laid out one by one (forward, backward, output, and the window LIFO with the engine control and NII), with every signal between them leaving a flop and each recursion register driving only its own loop, at the same latency and bit for bit,
- the LDPC decoder, with its code tables, loader walk, reference model, unit testbench and top-level tests,
- the read-beat ready of the HARQ gather taken from a flop, and a top parameter `LDPC_LANES` that builds the LDPC decoder with fewer lanes and refuses tables with a larger Z,
- a power method that takes the activity of every net from a zero-delay simulation of the synthesized netlist, the energy of the LDPC decoder from its own netlist replayed from a trace of its ports (`make power-ldpc`), and its area by part (`make synth-split`),
- layout flow fixes (extra hold uncertainty at the SRAM clock pins during repair, rows that the power grid does not reach removed, tracks at the LEF pitches, a keep on the engine units' mode registers in synthesis), with which every unit of `make pnr` closed under the constraints of that release, the engine as its four units and the LDPC decoder at 16 lanes beside its shifter at 96,
- the whole top synthesized and timed with the LDPC decoder, and the gate-level check run on it with an LDPC job.

Since release 1.2, main counts in the `cb_count` and `half_iters` of ABORTED and BUS_ERROR entries only the code blocks finished before the drop, sets `CQ_DONE` with the entry that fills the CQ, and lays the units out against minimum port delays that hold their boundaries. Its whole top, with the LDPC decoder at 96 lanes, has been synthesized, checked at gate level and power-analysed, the LDPC busy run included. VERSION still reads 1.2.

What release 1.2 and main do not meet, and every weakness we know of, is listed in the known issues, which hold no data corruption and no hang.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file, with `.f` file lists (`kfec_top.f`, and `kfec_top_sva.f` for the bound checkers) |
| `dv/` | testbenches (`tb_*`), the reference model (`ref`), SRAM macro models (`models`), formal harnesses (`formal`), the coverage report (`coverage`), mutants, the floating-point models (`perf`), the QPP table of E-UTRA Multiplexing and channel coding, Table 5.1.3-3 (`tests/fixtures`), and the LDPC test codes with their generator (`tests/cases`) |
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
| `make coverage` | the whole suite with Verilator line coverage and the cover points, merged, against 90 % of lines and branches. The channel figures and `tb_ref` run without coverage |
| `make formal` | the SymbiYosys proofs of `dv/formal`, one verdict per task |
| `make mutants` | applies each row of `dv/mutants/mutants.tsv` to a copy of the tree and runs its tests |
| `make mutants-equivalence` | the eqy proofs of the mutants listed as equivalent, outside CI |
| `make float` | the floating-point 1 % frame error points of the NumPy turbo decoder in both modes, and of the NumPy layered min-sum LDPC decoder with its points 0.25 dB and 1 dB above, outside CI |
| `make synth TOP=<module> LISTS=<list>` | OpenROAD flow synthesis and timing at the slow and fast corners, as synthesized and with every fanout buffered, in `/tmp` |
| `make synth-split TOP=kfec_ldpc_dec` | cell area and flops of the LDPC decoder by part (APP memory, check messages, edge signs, layer FIFO, decision copies, code tables, cyclic shifter, check-node lanes and the rest as control) on the netlist of `make synth`, which prints it after a synthesis of `kfec_ldpc_dec`. The parts are those of the power split, and the run fails if a part holds no cell or the cells do not add up to the area the flow reports |
| `make pnr` | layout of each unit in `PNR_UNITS` from the same configuration and constraints, then the routed figures. The top is laid out unit by unit because it is far past the specification's limit of 40,000 cells for a whole layout, and most of its logic does not shrink with smaller K or E. The turbo decoder goes as its memories (`kfec_turbo_mem`), its four control units and its engine, and the engine, which did not route whole, as its four units. The LDPC decoder goes at 16 lanes with its table, scheduler and control at full size, and its cyclic shifter alone at 96 lanes with its ports timed for its share of the decoder's cycle |
| `make gate` | the flop, latch and clock-gate models of the netlist build against the library cells in Icarus, the synthesized netlist from unknown state in Icarus, and top-level tests on the netlist in Verilator |
| `make power` | OpenSTA power at the typical corner on the synthesized top, with the activity of every pin from a zero-delay Verilator simulation of the netlist (SAIF): busy in max-log and in log-MAP mode, and idle. The run fails if a clock-gate output is not used exactly twice per enabled cycle, if a pin outside the listed constant set (`dv/power/constant_pins.txt`) has no activity, or if the annotated count is missing. It prints busy power split by unit, energy per trellis step of each engine part, and the energy per K = 6,144 block. Adding `busy_ldpc` to `POWER_RUNS` runs back-to-back N = 2,304, rate-1/2, Z = 96 code blocks at eight fixed iterations on a top with the 96-lane LDPC decoder, split by unit and by decoder part. The netlist build of the whole top takes about an hour and 19 GB |
| `make power-ldpc TOP=kfec_ldpc_dec` | OpenSTA power at the typical corner on the synthesized LDPC decoder alone. Its netlist is replayed cycle by cycle from a trace of its ports that a recorder bound to it writes in the RTL simulation of `tb_top` from reset: busy on back-to-back N = 2,304, rate-1/2, Z = 96 code blocks at eight fixed iterations, and idle. The replay fails on any output other than recorded, and the checks of `make power` apply, with the decoder's own clock port checked against the cycles in which it ran. It prints busy power by part, the code-block interval, the energy per code block and idle power. `POWER_LDPC_SOURCE=ldpc` takes a busy trace alone from `tb_ldpc` at the lanes of a reduced decoder |
| `make drc-masters SYNTH_WORK=<work> TOP=<unit>` | the router violations of one kind and layer in a layout's last DRC report (Metal2 shorts unless told otherwise), counted by the cell masters and nets at their locations |
| `make power-ldpc-rtl` | the traces of `make power-ldpc` replayed into the RTL decoder, a check of the recorder and the replay without a netlist |

`.ci/run` installs what it needs and runs lint, elab, test, coverage, formal and the mutants, and prints each target's verdict. CI runs the suite once, instrumented, as `make test COVERAGE=1`, and `make coverage` takes that run's data and verdicts when they were made from the same sources and flags (otherwise it runs the suite itself). The seven channel figures and the tests of `tb_ref` add no coverage, so they run from the plain build even then, and the coverage report lists them. Tests start as soon as their testbench is built, longest first, and the channel figures of 2,000 blocks run as shards whose per-block results are merged into one figure by `dv/merge_shards.py`. `tb_top` is compiled at -O3, which takes about a third off its simulation times against Verilator's default -Os. The plain testbenches of the mutant table are built in the background while lint and elab run, `tb_top` first, and `make test` waits for that one and runs the channel figures from it. Every mutant copy takes the objects its change leaves alone from ccache, which keeps its cache in the build folder. The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, eqy, Icarus Verilog 13, Python 3 with NumPy, and the OpenROAD flow with the IHP SG13G2 kit.

## Measured results

Each figure below was measured by the make target beside it. The paragraph after the tables says on which commit.

| figure | target | measured | make target |
|---|---|---|---|
| K = 6,144, rate 1/3, eight fixed iterations, back to back, DMA included | 52,000 cycles per block (radix-4 budget 28,000) | 25,093 cycles in the longest interval, 25,055 on average (15.7 Mbit/s at 64 MHz) | `make test TB=top TEST=fig_throughput` |
| frame error rate, 2,000 K = 512 blocks, rate 1/3, at 1.25 dB (0.25 dB above the floating-point 1 % point, taken as 1.0 dB) | 1 % | 0.05 % (1 block; 95 % interval 0.01 to 0.28 %), the same blocks as with the radix-2 engines | `make test TB=top TEST=fig_fer` |
| mean full iterations with CRC early termination, 2,000 blocks at 2.00 dB (1 dB above the same point) | 2.5 | 1.816, no block passing its CRC with wrong data, the same as with the radix-2 engines | `make test TB=top TEST=fig_et` |
| floating-point max-log-MAP 1 % frame error point, K = 512, R = 1/3, eight iterations, extrinsic scaled by 0.75 | reference | 0.998 dB (95 % interval 0.988 to 1.008 dB) | `make float` |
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
| line and branch coverage of the RTL, whole suite | 90 % each, every cover point hit | 99.8 % of lines (5,492 of 5,503), 99.6 % of branches (2,677 of 2,687), every cover point hit, LDPC ones included. The same data without the files of the channel figures and `tb_ref` gives the same figures and the same unhit points | `make coverage` |
| mutants | 30 rows, each killed or proved equivalent, at most two waived, and the rows added for later units | 42 rows: 39 killed, 2 proved equivalent with eqy, 1 waived (`tx-03`). The four log-MAP rows and the eight LDPC rows are killed | `make mutants`, `make mutants-equivalence` |
| formal | every task proved or bounded at its stated depth | 11 full proofs, 8 bounded tasks (depths 12 to 40), 9 cover tasks reached | `make formal` |
| units alone after synthesis, 15.6 ns clock, setup with every fanout buffered | no negative slack | The engine's units at commit 090af5b, with the loop registers at the slow corner against the 10.4 ns guide: `kfec_siso_fwd` +5.85 ns slow and +8.79 ns fast (12,664 cells, 435 flops, alpha loop 9.32 ns), `kfec_siso_bwd` +6.63 and +9.63 ns (13,195 cells, 593 flops, beta loop 8.96 ns), `kfec_siso_llr` +3.83 and +7.98 ns (29,578 cells, 997 flops), `kfec_siso_win` +4.27 and +5.42 ns (9,259 cells, 4,401 flops). `kfec_ldpc_dec` +6.07 ns slow and +6.16 ns fast (386,064 cells, 73,671 flops, 3 SRAM macros, 7.28 mm²), hold -0.36 ns slow before clock-tree synthesis on flop-to-SRAM-input paths, commit 577c509, with the area by part in the table below. `kfec_ldpc_shift` alone at 96 lanes +8.92 ns slow and +10.54 ns fast (13,817 cells) between the port delays of its share of the decoder's cycle. The other units have routed figures in the layout table | `make synth TOP=<unit> LISTS=<list>` |
| whole top after synthesis, 15.6 ns clock | no negative slack at either corner | main (commit 8b5428c), with the LDPC decoder at 96 lanes and the unit constraints: 827,707 cells with 82 SRAM macros in 20.16 mm². With every fanout buffered and no wires, setup +3.614 ns slow (from the AXI write-address ready input to the write engine's entry register) and +6.067 ns fast, hold -0.885 ns slow and -0.278 ns fast before clock-tree synthesis, from the AXI read-data input into the read engine's buffer macro. The forward loop takes 10.418 ns, 0.018 ns over the 10.4 ns guide, and the backward loop 10.228 ns, and no loop register reaches another unit. Release 1.2 (commit 7a15faa) had 838,350 cells in 20.25 mm², +4.235 and +6.127 ns, and loops of 10.058 and 9.700 ns. At commit 31bd2b6, before the LDPC decoder: 425,397 cells, +3.01 ns slow and +6.13 ns fast with every fanout buffered | `make synth TOP=kfec_top LISTS=kfec_top` |
| gate-level check of the synthesized top | decode and encode end to end, control outputs known after reset from X | on the netlist of the whole top with the LDPC decoder at 96 lanes (`make synth TOP=kfec_top LISTS=kfec_top`, commit 8b5428c, 827,707 cells, with the testbench of commit 3e181c5): `tb_cells`, `tb_gate` from X, and `gate_jobs`, `gate_ldpc` (five jobs, LDPC codes of Z = 8 and Z = 13 besides turbo and convolutional ones, 215 checks), `smoke`, `turbo_dec` and `cc_dec` of `tb_top` on the netlist pass. The Verilator build of the netlist took 915 s, and `make gate` peaked at 13.4 GB at `JOBS=8` | `make gate` |
| layout, unit by unit, 15.6 ns clock | every net routed, no router DRC violation, no negative slack at either corner | laid out again since commit 9df5907 against the unit hold budget of the architecture notes (Layout constraints), with the worst hold from an input and to an output: 21 units close (`kfec_irq`, `kfec_desc_fetch`, `kfec_power_ctrl`, `kfec_queue_sched`, `kfec_rx_output`, `kfec_csr`, `kfec_tx_path`, `kfec_dma_rd`, `kfec_dma_wr`, `kfec_viterbi`, `kfec_rate_recovery`, `kfec_siso_fwd`, `kfec_siso_bwd`, `kfec_siso_llr`, `kfec_siso_win`, `kfec_ldpc_dec` at 16 lanes, `kfec_ldpc_shift` at 96 lanes, `kfec_iter_ctrl`, `kfec_turbo_crc_chk`, `kfec_turbo_fetch` and `kfec_turbo_tail`), and `kfec_llr_buf` and `kfec_turbo_mem` miss after two attempts, see the table and the known issues. The engine, which missed its layout whole, goes as its four units. The glue of the top, the decode path and the turbo decoder (unit clock gates, reset synchronizer and a few flops between units) is in no unit, see the known issues. Figures in the table below | `make pnr` |
| CI, `.ci/run` on a clean clone with an empty `HOME` | about half an hour, within the two-hour limit | 356 tests passed. Two cores (`taskset`), commit 5cec5c7, with nothing heavy on the other six: 4,952 s (lint 188 s, elab 80 s, test 3,028 s, coverage 11 s, formal 335 s, mutants 1,310 s), 2,248 s inside the limit, past the half-hour aim | `.ci/run` |
| idle power, one queue enabled and empty, typical corner, whole top with the LDPC decoder at 96 lanes | under 5 % of busy | idle 1.135 mW, busy 118.03 mW on back-to-back K = 6,144 decodes in max-log mode: 0.96 %, before layout (no clock tree or wire load), netlist of `make synth TOP=kfec_top LISTS=kfec_top` (827,707 cells, commit 8b5428c). The LDPC decoder alone idles at 0.101 mW against 206.6 mW busy (0.05 %) | `make power`, `make power-ldpc` |
| energy of one K = 6,144 block, eight fixed iterations (busy power times the block interval of the same simulation), max-log mode, same netlist | no higher than release 1.0 by the same method (74.24 uJ) | 46.14 uJ (118.03 mW, 25,058 cycles): met. 43.40 uJ on the netlist of commit 31bd2b6, before the engine's split into units and without the LDPC decoder | `make power` |
| the same in log-MAP mode with the reset table | reported | 50.78 uJ (129.91 mW) | `make power` |
| energy per LDPC code block, N = 2,304, rate 1/2, Z = 96, eight fixed iterations, back to back | reported | 10.35 uJ on the whole top (same netlist, run `busy_ldpc`): 252.31 mW over a code-block interval of 2,629.9 cycles, of which the LDPC decoder takes 8.40 uJ, the loader 0.71, the LLR buffer 0.38, the unit clock gates 0.22, the DMA engines 0.34 and the descriptor fetch 0.18. Within the decoder the layer FIFO draws 73.6 mW, the APP memory 63.3, the check-node lanes 20.4, the check messages 19.5, control 11.0, the shifters 6.9, the edge signs 3.8, the decision copies 3.7 and the code tables 2.7. The decoder's own netlist (commit 577c509), replayed from a trace of its ports, gives 8.47 uJ | `make power POWER_RUNS="busy busy_logmap idle busy_ldpc"`, `make power-ldpc` |

Busy power by unit (`make power`), in mW, each design measured from its own commit's netlist with the same method: activity of every pin from a zero-delay simulation of the synthesized top over 100,000 cycles of back-to-back K = 6,144 decodes at eight iterations, every clock-gate output checked against its enabled cycles, typical corner, no clock tree or wire load. These figures replace those of the earlier method, which propagated the activity of unnamed nets in OpenSTA and read the engines far higher (268.8 mW against 78.2 mW for commit 5f66847).

| unit | release 1.0 | radix-4, before log-MAP | release 1.1, max-log mode | commit 31bd2b6, max-log mode | commit 31bd2b6, log-MAP mode | release 1.2, max-log mode | release 1.2, log-MAP mode | commit 8b5428c, max-log mode | commit 8b5428c, log-MAP mode |
|---|---|---|---|---|---|---|---|---|---|
| turbo decoder engines | 49.32 | 96.10 | 78.17 | 51.67 | 63.36 | 56.09 | 71.81 | 55.81 | 67.69 |
| turbo memories | 13.00 | 65.45 | 17.38 | 17.39 | 17.38 | 17.39 | 17.39 | 17.43 | 17.42 |
| LLR buffer | 9.87 | 14.72 | 14.72 | 14.72 | 14.72 | 14.74 | 14.74 | 14.87 | 14.87 |
| loader | 10.89 | 14.50 | 14.77 | 14.78 | 14.78 | 16.04 | 16.04 | 16.06 | 16.07 |
| unit clock gates | 2.31 | 8.47 | 3.02 | 2.95 | 2.95 | 3.25 | 3.25 | 3.28 | 3.28 |
| turbo decoder control | 2.15 | 2.68 | 2.78 | 2.78 | 2.78 | 2.79 | 2.79 | 2.78 | 2.78 |
| DMA read and write | 3.49 | 3.38 | 3.38 | 3.38 | 3.38 | 3.39 | 3.39 | 3.42 | 3.42 |
| descriptor fetch | 2.25 | 1.57 | 1.62 | 1.62 | 1.62 | 2.52 | 2.52 | 2.52 | 2.52 |
| LDPC decoder, 16 lanes | | | | | | 0.04 | 0.04 | | |
| LDPC decoder, 96 lanes | | | | | | | | 0.12 | 0.12 |
| rest | 2.05 | 1.74 | 1.74 | 1.74 | 1.74 | 1.75 | 1.75 | 1.75 | 1.75 |
| busy power | 95.33 | 208.59 | 137.57 | 111.02 | 122.70 | 118.00 | 133.73 | 118.03 | 129.91 |
| block interval, cycles | 49,922.5 | 25,072.5 | 25,072.5 | 25,058.0 | 25,058.0 | 25,058.0 | 25,058.0 | 25,058.0 | 25,058.0 |
| energy per block | 74.24 uJ | 81.58 uJ | 53.81 uJ | 43.40 uJ | 47.96 uJ | 46.13 uJ | 52.28 uJ | 46.14 uJ | 50.78 uJ |

Energy per trellis step of one engine (`make power`), in pJ: the part's power per engine times the block interval over the 49,152 steps an engine takes per block (16 half-iterations of 3,072 steps). The limit of each part is its radix-2 value. The engine limit is the budget power (release 1.0's 74.24 uJ over the block interval of commit 31bd2b6, 189.92 mW) less everything outside the engines (59.35 mW), so 130.57 mW for both engines or 519.3 pJ per step of one. The sum of the part limits, 390.70 pJ, is inside it. Taken again on the netlist of commit 8b5428c, whose parts outside the engines draw 62.23 mW, the engine limit would be 507.8 pJ.

| part | release 1.0 (limit) | radix-4, before log-MAP | release 1.1, max-log mode | commit 31bd2b6, max-log mode | commit 31bd2b6, log-MAP mode | release 1.2, max-log mode | release 1.2, log-MAP mode | commit 8b5428c, max-log mode | commit 8b5428c, log-MAP mode |
|---|---|---|---|---|---|---|---|---|---|
| forward | 17.42 | 26.35 | 36.20 | 32.77 | 46.39 | 37.19 | 54.83 | 38.03 | 51.54 |
| backward | 26.25 | 27.85 | 35.00 | 29.59 | 38.53 | 45.77 | 60.12 | 46.76 | 59.16 |
| output | 72.24 | 74.67 | 97.16 | 92.00 | 116.07 | 85.54 | 116.27 | 85.70 | 107.22 |
| window LIFO | 254.58 | 243.43 | 133.17 | 46.68 | 46.50 | 48.29 | 48.11 | 45.09 | 44.92 |
| NII and engine control | 20.22 | 10.05 | 9.47 | 4.44 | 4.45 | 6.24 | 6.23 | 6.35 | 6.34 |
| engine | 390.70 | 382.35 | 311.00 | 205.47 | 251.94 | 223.02 | 285.56 | 221.93 | 269.17 |

Release 1.0 is commit 30adf2c, the radix-4 column is commit 44e95f3, the radix-4 decoder before its energy work and before the log-MAP mode, and release 1.1 is commit 5f66847. Commit 31bd2b6 has the reworked engines (window start vectors loaded at the register input, log-MAP logic held still in max-log mode, beta registered as it leaves the recursion, bit-reversed LIFO addresses, LIFO popped from its read register) and no LDPC decoder. Its engine computes as the engine of main, which has since been split into four units with copies of its loop registers, bit for bit and at the same latency. In max-log mode the engines draw 51.67 mW, well below the 96.10 mW of commit 44e95f3, and the whole engine spends 205.47 pJ per step against its limit of 519.3 pJ. Release 1.2 is measured on the top with the LDPC decoder at 16 lanes (`make synth TOP=kfec_top LISTS=kfec_top PARAMS=LDPC_LANES=16`, RTL of commit 0e35186, synthesized before the keep on the engine's mode registers), whose power build took 1,415 s and 12.5 GB. Commit 8b5428c, whose RTL is that of main, is measured on the whole top with the LDPC decoder at 96 lanes, whose power build took 3,394 s and 19.1 GB at `JOBS=8`. Its engine RTL is that of release 1.2, and its netlist was synthesized with the keep on each engine unit's mode register, which the release 1.2 netlist lacked. The engines of release 1.2 are split into units, whose copies of the loop registers and flops at the unit boundaries take the backward part from 29.59 to 45.77 pJ per step and the forward part from 32.77 to 37.19 pJ, while the output part falls from 92.00 to 85.54 pJ. The whole engine spends 223.02 pJ per step against its limit of 519.3 pJ. The forward, backward and output parts still spend more per step than their radix-2 limits, a miss after two attempts listed in the known issues.

LDPC decoder at 96 lanes by part: cell area and flops after synthesis (`make synth TOP=kfec_ldpc_dec LISTS=kfec_ldpc_dec`, commit 577c509), and busy power on back-to-back N = 2,304, rate-1/2, Z = 96 code blocks at eight fixed iterations with the energy per code block of 2,629 cycles (`make power-ldpc`, same netlist, traces from commit c0ee6ca). Cells without a name are placed by the named cells they feed, as in the unit split.

| part | cells | flops | area, mm² | busy power, mW | energy per code block, uJ |
|---|---|---|---|---|---|
| layer FIFO | 47,190 | 21,600 | 1.449 | 73.85 | 3.029 |
| APP memory | 44,619 | 19,200 | 1.306 | 62.79 | 2.575 |
| check messages | 44,891 | 18,720 | 1.270 | 19.12 | 0.784 |
| check-node lanes | 107,743 | 4,128 | 1.205 | 22.51 | 0.923 |
| decision copies | 51,380 | 4,502 | 0.681 | 4.04 | 0.166 |
| cyclic shifters | 46,510 | 768 | 0.460 | 6.80 | 0.279 |
| control | 25,022 | 2,044 | 0.325 | 11.02 | 0.452 |
| edge signs (3 SRAM macros) | 1,168 | 193 | 0.306 | 3.83 | 0.157 |
| code tables | 17,541 | 2,516 | 0.273 | 2.64 | 0.108 |
| decoder | 386,064 | 73,671 | 7.276 | 206.59 | 8.473 |

Unit layouts (`make pnr`), routed figures at the slow and fast corners. Rows with a commit are laid out against the unit hold budget of the architecture notes (Layout constraints), with the constraints and scripts of that commit and the unit's RTL as on main. The row marked earlier used an input minimum delay of 0.78 ns and an output minimum of -0.2 ns, which counted on 0.58 ns of hold at every unit boundary that no unit guaranteed:

| unit | commit | nets | cell area | setup slow / fast | hold slow / fast | input / output hold, slow / fast | result |
|---|---|---|---|---|---|---|---|
| `kfec_irq` | 01186d9 | 1,953 | 23,852 um² | +7.567 / +9.584 ns | +0.421 / +0.194 ns | +0.421 / +0.207 ns, +1.190 / +0.269 ns | closed |
| `kfec_desc_fetch` | f9ca724 | 11,795 | 166,083 um² | +4.965 / +8.600 ns | +0.463 / +0.046 ns | +0.695 / +0.298 ns, +0.640 / +0.046 ns | closed |
| `kfec_power_ctrl` | 9df5907 | 88 | 1,214 um² | +3.989 / +5.306 ns | +0.401 / +0.197 ns | +0.401 / +0.221 ns, +1.019 / +0.197 ns | closed |
| `kfec_queue_sched` | f9ca724 | 11,895 | 165,450 um² | +0.493 / +4.144 ns | +0.460 / +0.190 ns | +0.593 / +0.222 ns, +1.022 / +0.217 ns | closed |
| `kfec_rx_output` | f9ca724 | 6,611 | 89,172 um² | +0.857 / +4.065 ns | +0.472 / +0.125 ns | +0.627 / +0.234 ns, +0.782 / +0.125 ns | closed |
| `kfec_csr` | 9df5907 | 12,889 | 194,917 um² | +2.193 / +4.652 ns | +0.474 / +0.195 ns | +0.546 / +0.246 ns, +1.011 / +0.242 ns | closed |
| `kfec_tx_path` | 547fe73 | 21,945 | 376,924 um² and 5 macros | +3.088 / +8.862 ns | +0.463 / +0.191 ns | +0.922 / +0.361 ns, +1.238 / +0.333 ns | closed |
| `kfec_dma_rd` | f9ca724 | 26,608 | 430,441 um² and 2 macros | +2.540 / +7.634 ns | +0.459 / +0.190 ns | +0.848 / +0.375 ns, +1.018 / +0.226 ns | closed |
| `kfec_dma_wr` | f9ca724 | 23,973 | 389,202 um² and 2 macros | +0.555 / +3.934 ns | +0.460 / +0.162 ns | +1.100 / +0.474 ns, +0.862 / +0.162 ns | closed |
| `kfec_llr_buf` | f9ca724 | 15,445 | 177,976 um² and 48 macros | -0.488 / +4.290 ns | +0.463 / +0.191 ns | +1.523 / +0.486 ns, +1.350 / +0.434 ns | miss after two attempts, setup at the slow corner from a request input through hold delay cells into an SRAM enable. First attempt (commit 9df5907): -0.589 ns. The second repaired hold with smaller margins, see the known issues |
| `kfec_viterbi` | f9ca724 | 25,329 | 347,848 um² and 2 macros | +1.022 / +4.121 ns | +0.458 / +0.189 ns | +1.146 / +0.447 ns, +1.000 / +0.247 ns | closed |
| `kfec_turbo_mem` | 6331e0a | 11,536 | 144,880 um² and 18 macros | +0.212 / +3.859 ns | +0.468 / +0.193 ns | +1.665 / +0.659 ns, +1.174 / +0.338 ns | miss after two attempts: one Metal5 short between a signal net and VSS left by detailed routing, every net routed and every slack positive. The first attempt (commit 9df5907) stopped in clock-tree repair at the default limit of hold buffers |
| `kfec_rate_recovery` | 9df5907 | 36,411 | 526,214 um² and 2 macros | +0.342 / +3.856 ns | +0.463 / +0.182 ns | +0.984 / +0.374 ns, +1.110 / +0.297 ns | closed, 35 % core at 0.55 density |
| `kfec_siso_fwd` | f9ca724 | 12,812 | 148,759 um² | +0.681 / +8.204 ns | +0.477 / +0.053 ns | +0.561 / +0.274 ns, +0.592 / +0.053 ns | closed, worst setup path from the alpha loop register into its copy for the window unit |
| `kfec_siso_bwd` | f9ca724 | 14,169 | 167,456 um² | +0.598 / +8.679 ns | +0.455 / +0.060 ns | +0.606 / +0.251 ns, +0.603 / +0.060 ns | closed, worst setup path from the beta loop register into its window-end copy |
| `kfec_siso_llr` | f9ca724 | 24,968 | 298,004 um² | +0.476 / +6.862 ns | +0.474 / +0.106 ns | +0.903 / +0.369 ns, +0.723 / +0.106 ns | closed, worst setup path from the alpha input into its register |
| `kfec_siso_win` | f9ca724 | 18,013 | 423,632 um² | +0.304 / +3.810 ns | +0.465 / +0.190 ns | +0.796 / +0.247 ns, +1.027 / +0.241 ns | closed |
| `kfec_siso` | earlier | about 60,000 cells after placement |  | -0.019 ns slow after global routing |  | not reported | whole engine, no longer laid out: miss after two attempts on the engine of commit 1227fc5: detailed routing stopped at 24,369 violations, mostly Metal2 shorts |
| `kfec_ldpc_dec` at 16 lanes | 9df5907 | 89,265 | 1,987,329 um² | +1.335 / +4.129 ns | +0.460 / +0.191 ns | +1.239 / +0.499 ns, +2.048 / +0.687 ns | closed at 16 lanes, 30 % core at 0.50 density, 6,014 s of flow time |
| `kfec_ldpc_shift` at 96 lanes | f9ca724 | 15,338 | 196,955 um² | +2.380 / +8.019 ns | +0.896 / +0.175 ns | +0.896 / +0.175 ns, +0.896 / +0.175 ns | closed, alone between the port delays of its share of the decoder's cycle, 25 % core at 0.42 density. It has no flops, so every figure is port to port |
| `kfec_iter_ctrl` | f9ca724 | 1,218 | 20,541 um² | +3.243 / +4.977 ns | +0.441 / +0.162 ns | +0.441 / +0.237 ns, +0.979 / +0.162 ns | closed |
| `kfec_turbo_crc_chk` | 9df5907 | 1,859 | 21,887 um² | +1.476 / +5.086 ns | +0.380 / +0.196 ns | +0.380 / +0.200 ns, +1.065 / +0.218 ns | closed |
| `kfec_turbo_fetch` | f9ca724 | 4,961 | 60,886 um² | +2.172 / +4.557 ns | +0.467 / +0.155 ns | +0.492 / +0.229 ns, +0.918 / +0.155 ns | closed |
| `kfec_turbo_tail` | 9df5907 | 1,236 | 15,274 um² | +6.460 / +9.188 ns | +0.469 / +0.195 ns | +0.610 / +0.302 ns, +1.095 / +0.228 ns | closed |

CI ran on two cores on a clean clone of commit 5cec5c7. The commits after it change the README, the known issues and the shared helpers of the dropped-job count tests (commit bfce38d), after which those tests, `smoke` and two coalescing tests of `tb_top` were run again and pass. The whole top was synthesized on main (commit 8b5428c), and `make gate` and `make power` ran on that netlist. `make power-ldpc` comes from the netlist of commit 577c509, whose decoder RTL is that of main. The simulated figures of the table above come from `make test`. The glue between units is in no layout and the top has not been placed whole, see the known issues. The decoding figures are also checked bit for bit against the reference model in every block.
