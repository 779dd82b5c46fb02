# Kupang-FEC

Kupang-FEC is a forward-error-correction subsystem for the baseband of a battery-powered narrowband satellite terminal, written in SystemVerilog for IHP SG13G2 at 64 MHz. It takes a whole transport block per descriptor from one of four submission rings, runs it through turbo or tail-biting convolutional encoding or decoding with LTE-style rate matching and HARQ soft combining, moves all data itself over an AXI4 manager, and posts a completion entry. The turbo decoder stops iterating as soon as the block checks, and every unit runs on its own gated clock only while it has work.

```
 AXI4-Lite ──► kfec_csr ◄──► kfec_queue_sched ──► kfec_irq ──► irq_o
                                 │ strict priority, CQ credits, four tags
                                 ▼
                           kfec_desc_fetch ─────────────────────┐
                                 │ decode                       │ encode
                                 ▼                              ▼
        kfec_rate_recovery (LLR staging, HARQ combine)     kfec_tx_seg (TB CRC, segments, CB CRC)
                 │ LLR buffer, two halves of four banks         ▼
        kfec_turbo_dec (2 × kfec_siso) │ kfec_viterbi       kfec_turbo_enc │ kfec_cc_enc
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
- AXI4 manager with eight bursts in flight each way and byte realignment.
- AMBA Q-channel with accept and deny, a register port that closes and drains before the decision, and QACTIVE taken from the port with no clock in between. Twelve unit clock gates (register bank, scheduler, statistics, descriptor fetch, both DMA engines, loader, turbo decoder, Viterbi decoder, decode output, transmit path, LLR buffer), a clock gate per word of every flop array, and SRAM macros with their memory enable low in every cycle without an access.

The VERSION register reads 1.1. Release 1.0 contains every feature of the requirements in RTL, with its testbenches, reference model, formal proofs and mutant table, and the scripts that take it through synthesis, unit layout, the gate-level check and the power estimate. Release 1.1 adds the first two items of the later work and the energy work of the faster decoder:

- radix-4 decoder engines with four-way banked decoder memories, and a loader that moves two values per cycle,
- the log-MAP mode with its four table registers,
- hard-decision copies in SRAM macros and a clock gate per word of every flop array,
- a power estimate that checks its gated clocks against the simulation and splits busy power by unit.

Several targets are missed, among them the energy per block and the layout of the radix-4 engine and the loader. Those misses and every weakness we know of are listed in `doc/known_issues.rst`, which holds no data corruption and no hang.

## Repository

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file, with `.f` file lists (`kfec_top.f`, and `kfec_top_sva.f` for the bound checkers) |
| `dv/` | testbenches (`tb_*`), the reference model (`ref`), SRAM macro models (`models`), formal harnesses (`formal`), the coverage report (`coverage`), mutants, the floating-point model (`perf`), and the QPP table taken from the specification (`tests/fixtures`) |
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
| `make float` | the floating-point 1 % frame error points of the NumPy decoder in both modes, outside CI |
| `make synth TOP=<module> LISTS=<list>` | OpenROAD flow synthesis and timing at the slow and fast corners, as synthesized and with every fanout buffered, in `/tmp` |
| `make pnr` | layout of each unit in `PNR_UNITS` from the same configuration and constraints, then the routed figures. The top is laid out unit by unit because it is far past the 40,000 cells up to which a whole layout is asked for, and most of its logic does not shrink with smaller K or E. The turbo decoder goes as its engine (`kfec_siso`) and its memories (`kfec_turbo_mem`) |
| `make gate` | the flop, latch and clock-gate models of the netlist build against the library cells in Icarus, the synthesized netlist from unknown state in Icarus, and top-level tests on the netlist in Verilator |
| `make power` | OpenSTA power at the typical corner on the synthesized top, with activity from RTL simulation: busy in max-log and in log-MAP mode, and idle. Every clock-gate output gets two toggles per cycle with its latched enable high, and the run fails if any gated net is used at another rate. It prints busy power split by unit and the energy per K = 6,144 block |

`.ci/run` installs what it needs and runs lint, elab, test, coverage, formal and the mutants, and prints each target's verdict. CI runs the suite once, instrumented, as `make test COVERAGE=1`, and `make coverage` takes that run's data and verdicts when they were made from the same sources and flags (otherwise it runs the suite itself). Tests start as soon as their testbench is built, longest first, and the five channel figures of 2,000 blocks run as shards whose per-block results are merged into one figure by `dv/merge_shards.py`. The plain testbenches of the mutant table are built in the background while lint and elab run, and every mutant copy takes the objects its change leaves alone from ccache, which keeps its cache in the build folder. The tools are Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys, eqy, Icarus Verilog 13, Python 3 with NumPy, and the OpenROAD flow with the IHP SG13G2 kit.

## Measured results

Each figure below was measured by the make target beside it. The paragraph after the tables says on which commit.

| figure | target | measured | make target |
|---|---|---|---|
| K = 6,144, rate 1/3, eight fixed iterations, back to back, DMA included | 52,000 cycles per block (radix-4 budget 28,000) | 25,084 cycles (15.7 Mbit/s at 64 MHz) | `make test TB=top TEST=fig_throughput` |
| frame error rate, 2,000 K = 512 blocks, rate 1/3, at 1.25 dB (0.25 dB above the floating-point 1 % point, taken as 1.0 dB) | 1 % | 0.05 % (1 block; 95 % interval 0.01 to 0.28 %), the same blocks as with the radix-2 engines | `make test TB=top TEST=fig_fer` |
| mean full iterations with CRC early termination, 2,000 blocks at 2.00 dB (1 dB above the same point) | 2.5 | 1.816, no block passing its CRC with wrong data, the same as with the radix-2 engines | `make test TB=top TEST=fig_et` |
| floating-point max-log-MAP 1 % frame error point, K = 512, R = 1/3, eight iterations | reference | 0.998 dB (95 % interval 0.988 to 1.008 dB) | `make float` |
| floating-point log-MAP 1 % frame error point, K = 512, R = 1/3, eight iterations, exact max*, no extrinsic scaling | reference | 0.918 dB (95 % interval 0.907 to 0.932 dB) | `make float` |
| log-MAP mode, frame error rate, 2,000 blocks with the payload and noise seeds of the max-log figure and the reset table, at 1.168 dB (0.25 dB above the floating-point log-MAP 1 % point) | 1 % | 0.35 % (7 blocks) | `make test TB=top TEST=fig_fer_logmap` |
| log-MAP mode, mean full iterations with CRC early termination, 2,000 blocks at 1.918 dB | 2.5 | 1.831, no block passing its CRC with wrong data | `make test TB=top TEST=fig_et_logmap` |
| both modes on the same 2,000 blocks at 0.998 dB, the floating-point max-log 1 % point | reported | max-log 2.15 % (43 blocks), log-MAP 0.90 % (18 blocks); 25 blocks wrong in max-log mode only, none in log-MAP mode only | `make test TB=top TEST=fig_gain` |
| turbo half-iteration at K = 6,144, drain included | 1,620 cycles in either mode | 1,567 cycles in both modes | `make test TB=turbo_dec TEST=throughput`, `make test TB=turbo_dec TEST=throughput_logmap` |
| loader alone, K = 6,144, rate 1/3, first LLR read to last HARQ write response | 24,000 cycles each | new data 17,752 cycles, combine 20,074 cycles | `make test TB=top TEST=loader_time` |
| line and branch coverage of the RTL, whole suite | 90 % each, every cover point hit | 99.9 % of lines (4,433 of 4,438), 99.7 % of branches (2,172 of 2,178), every cover point hit | `make coverage` |
| mutants | 30 rows, each killed or proved equivalent, at most two waived, and four more rows for the log-MAP mode | 34 rows: 31 killed, 2 proved equivalent with eqy, 1 waived (`tx-03`). The four log-MAP rows are killed | `make mutants`, `make mutants-equivalence` |
| formal | every task proved or bounded at its stated depth | 8 full proofs, 5 bounded tasks (depths 12 to 40), 7 cover tasks reached | `make formal` |
| units alone after synthesis, 15.6 ns clock, setup at the slow corner with every fanout buffered | no negative slack | `kfec_turbo_dec` +5.53 ns slow and +6.18 ns fast (215,793 cells, 13,439 flops and 18 SRAM macros in 4.09 mm², worst path in an engine's backward unit), `kfec_siso` +5.63 ns with its log-MAP datapath (102,357 cells, worst path from an input to an output, the recursion loops have more), `kfec_turbo_mem` +5.68 ns. The other units have routed figures in the layout table | `make synth TOP=<unit> LISTS=kfec_turbo_dec` |
| whole top after synthesis, 15.6 ns clock | no negative slack at either corner | 441,046 cells with 79 SRAM macros and 31,917 flops, 13.03 mm². Setup +5.01 ns slow and +6.13 ns fast with every fanout buffered, before placement (-38.6 ns slow unbuffered). Hold -0.71 ns slow and -0.26 ns fast before clock-tree synthesis, on flop-to-SRAM-input paths | `make synth TOP=kfec_top LISTS=kfec_top` |
| gate-level check of the synthesized top | decode and encode end to end, control outputs known after reset from X | on the netlist of the current design (441,046 cells): the flop, latch and clock-gate models match the library cells (`tb_cells`), every control output is known after reset from X in Icarus (`tb_gate`), and `gate_jobs`, `smoke`, `turbo_dec` and `cc_dec` of `tb_top` pass on the netlist in Verilator, whose build took 592 s. `tb_gate` failed in that run on the package's table reset value, written as a named pattern that Icarus does not read, and passed when run again alone after it was rewritten as a concatenation | `make gate` |
| layout, unit by unit, 15.6 ns clock | every net routed, no router DRC violation, no negative slack at either corner | `kfec_irq`, `kfec_desc_fetch`, `kfec_power_ctrl`, `kfec_queue_sched`, `kfec_rx_output`, `kfec_csr`, `kfec_tx_path`, `kfec_dma_rd`, `kfec_dma_wr` and `kfec_llr_buf` pass. `kfec_viterbi` routes clean but misses hold by 0.19 ns, a miss after three attempts. Of the other radix-4 units, all misses after their second attempt, `kfec_rate_recovery` routes clean but misses hold by 0.054 ns, `kfec_turbo_mem` routed with no violation but failed the final power-grid connectivity check, and `kfec_siso` had not finished detailed routing, with its beta recursion at the edge of the clock after placement. Figures in `doc/known_issues.rst` | `make pnr` |
| CI, `.ci/run` on a clean clone with an empty `HOME` | about half an hour, within the two-hour limit | 279 tests passed. Eight cores, commit bac429e, beside two layouts with eight router threads: 2,303 s (lint 58 s, elab 19 s, test 837 s, coverage 16 s, formal 257 s, mutants 1,115 s). Two of the eight cores, commit 8db25f5, the layouts held on the other six: 4,066 s (lint 54 s, elab 18 s, test 2,388 s, coverage 14 s, formal 352 s, mutants 1,240 s) | `.ci/run` |
| idle power, one queue enabled and empty, typical corner, synthesized netlist | under 5 % of busy | idle 1.037 mW, busy 328.4 mW on back-to-back K = 6,144 decodes in max-log mode: 0.32 %, before layout (no clock tree or wire load) | `make power` |
| energy of one K = 6,144 block, eight fixed iterations (busy power times the block interval of the same simulation), max-log mode | no higher than release 1.0 by the same method (84.2 uJ) | 128.5 uJ (328.4 mW, 25,072.5 cycles): missed, see the split below and `doc/known_issues.rst` | `make power` |
| the same in log-MAP mode with the reset table | reported | 221.9 uJ (567.4 mW, 25,072.5 cycles) | `make power` |

Busy power by unit (`make power`), in mW, each design measured from its own commit with the same method: every clock-gate output annotated from the enabled cycles of the simulation, activity of the rest from RTL simulation of back-to-back K = 6,144 decodes at eight iterations and OpenSTA's propagation, typical corner, no clock tree or wire load.

| unit | release 1.0 | radix-4, max-log engines | current design, max-log mode | current design, log-MAP mode |
|---|---|---|---|---|
| turbo decoder engines | 62.1 | 165.8 | 268.8 | 507.8 |
| turbo memories | 13.0 | 63.8 | 17.4 | 17.4 |
| LLR buffer | 9.8 | 14.6 | 14.6 | 14.6 |
| loader | 10.9 | 14.5 | 14.7 | 14.7 |
| unit clock gates | 2.3 | 8.5 | 3.0 | 3.0 |
| turbo decoder control | 2.2 | 2.8 | 2.9 | 2.9 |
| DMA read and write | 3.5 | 3.3 | 3.3 | 3.3 |
| descriptor fetch | 2.3 | 1.6 | 1.6 | 1.6 |
| rest | 2.2 | 2.0 | 2.0 | 2.0 |
| busy power | 108.1 | 276.8 | 328.4 | 567.4 |
| block interval, cycles | 49,922.5 | 25,072.5 | 25,072.5 | 25,072.5 |
| energy per block | 84.2 uJ | 108.3 uJ | 128.5 uJ | 221.9 uJ |

Release 1.0 is commit 30adf2c, and the radix-4 column is commit 44e95f3, the radix-4 decoder before its energy work and before the log-MAP mode. With the earlier method, which left the activity of the gated clocks to OpenSTA, those two read 52.3 mW and 154.9 mW. Inside the current engines in max-log mode, the output unit takes 91.5 mW, the backward and forward units 72.2 and 69.8 mW, and the window LIFOs 29.7 mW.

Unit layouts (`make pnr`), routed figures at the slow and fast corners:

| unit | nets | cell area | setup slow / fast | hold slow / fast | result |
|---|---|---|---|---|---|
| `kfec_irq` | 1,920 | not recorded | +8.27 / +9.90 ns | +0.44 / +0.19 ns | closed |
| `kfec_desc_fetch` | 6,132 | not recorded | +7.45 / +9.58 ns | +0.47 / +0.17 ns | closed |
| `kfec_power_ctrl` | 75 | not recorded | +5.93 / +6.11 ns | +0.49 / +0.20 ns | closed |
| `kfec_queue_sched` | 10,745 | not recorded | +2.64 / +5.07 ns | +0.30 / +0.19 ns | closed |
| `kfec_rx_output` | 5,555 | 74,708 um² | +2.15 / +5.42 ns | +0.46 / +0.16 ns | closed |
| `kfec_csr` | 11,580 | 177,238 um² | +2.76 / +4.87 ns | +0.23 / +0.19 ns | closed |
| `kfec_tx_path` | 21,222 | 357,600 um² and 5 macros | +2.98 / +9.01 ns | +0.058 / +0.026 ns | closed |
| `kfec_dma_rd` | 25,325 | 409,523 um² and 2 macros | +3.83 / +8.20 ns | +0.37 / +0.19 ns | closed |
| `kfec_dma_wr` | 22,103 | 358,402 um² and 2 macros | +2.50 / +4.79 ns | +0.107 / +0.066 ns | closed |
| `kfec_viterbi` | 23,660 | 327,476 um² and 2 macros | +4.21 / +5.44 ns | -0.190 / -0.047 ns | miss after three attempts: routed with no violation, hold missed on ACS decision flops into the survivor SRAM |
| `kfec_llr_buf` | 14,309 | 159,734 um² and 48 macros | +3.27 / +5.04 ns | +0.254 / +0.194 ns | closed |
| `kfec_turbo_mem` | | | | | miss after two attempts: routed with no router violation, final report stopped on the VSS connectivity check |
| `kfec_rate_recovery` | 30,065 | 431,655 um² and 2 macros | +0.492 / +3.968 ns | -0.054 / -0.005 ns | miss after two attempts: routed with no violation, hold missed from the staging word register into a staging macro's address |
| `kfec_siso` | 64,275 after placement | | -0.00 ns slow after global routing | met after global routing | miss after two attempts: 50,940 violations after the second detailed-routing pass, the beta recursion at the edge of the clock once placed |

The six CI targets ran on a clean clone of commit bac429e, and after it only documents changed. The power figures and the gate-level check come from the netlist of commit bd51889, synthesized with this release's VERSION value. The RTL has changed since only in the form of the table registers' reset value and of the RAM wrappers' macro instances, which elaborate to the same design, and in a branch of the RAM wrappers that only the formal proofs compile. The layout figures come from commits whose RTL for those units elaborates to the same design as now, apart from the VERSION constant in `kfec_csr`. The layout is not closed, see `doc/known_issues.rst`. The decoding figures are also checked bit for bit against the reference model in every block.
