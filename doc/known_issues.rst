Known issues
============

Each line is a target not met or not measured, or a weakness we found. Every feature of the requirements is built. A failing test stays in its ``tests.txt`` and is listed in ``dv/known_failures.txt`` as well, so that it runs and reports without failing CI. No test fails at present.

Targets not met or not measured
-------------------------------

* The whole top has not been placed, so its timing after layout is not known. After synthesis on main (``make synth TOP=kfec_top LISTS=kfec_top``, commit 8b5428c, with the LDPC decoder at 96 lanes, 32 minutes) it has 827,707 cells and 82 SRAM macros in 20.16 mm². With every fanout buffered and no wires, setup slack is +3.614 ns at the slow corner, from the AXI write-address ready input to the write engine's entry register, and +6.067 ns at the fast one, and hold slack -0.885 ns slow and -0.278 ns fast before clock-tree synthesis, from the AXI read-data input into the read engine's buffer macro, which the unit layouts repair. Its forward loop takes 10.418 ns, 0.018 ns over the 10.4 ns guide, and its backward loop 10.228 ns. The guide is not a target, and the layout of ``kfec_siso_fwd`` closes with 0.681 ns to spare on that loop. An earlier synthesis of the top (commit c0ee6ca) had the engine's loops at 10.65 ns (forward) and 10.77 ns (backward), over the 10.4 ns guide, and a path of 10.81 ns from the backward loop register into the output unit of the other engine. Synthesis had merged the equal mode registers (``logmap_q``) of the forward, backward and output units of both engines into one, and in max-log mode that register masks every correction lookup, so ABC built lookup nodes of both engines from one copy. A keep on each unit's mode register (``syn/keep_modes.tcl``, in the flow's canonicalize step) stops the merge without an RTL change, and the timing report of ``make synth`` fails when a loop register reaches another unit. With it no loop register of the top reaches another unit. The release 1.2 synthesis had 838,350 cells in 20.25 mm² (loops 10.058 and 9.700 ns) where that of commit 5ebf15e, whose RTL differs only in the VERSION value, had 826,104. The cause of the difference was not traced, because the files of the earlier run were lost with a restart of the machine. Before the LDPC decoder (commit 31bd2b6) the top had 425,397 cells in 12.89 mm², with +3.01 ns of setup slack at the slow corner and +6.13 ns at the fast one after fanout buffering.
* ``make pnr`` lays the block out unit by unit, because the top has far more than the specification's 40,000 cells for a whole layout and no size parameter would bring it under that. The turbo decoder goes as its memories (``kfec_turbo_mem``), its four control units and the four units of its engine, and the LDPC decoder at 16 lanes beside its shifter at 96. The glue above the units is in no layout: the unit clock gates and reset synchronizer of ``kfec_top``, the clock gates of ``kfec_rx_path``, and the wiring and few flops of ``kfec_top``, ``kfec_rx_path`` and ``kfec_turbo_dec``. Every figure comes from ``syn/config.mk`` and ``syn/constraint.sdc`` as committed at the time of the run. KLayout DRC and LVS were not run.

  - Since commit 9df5907 the units are laid out against minimum port delays that hold each unit boundary (architecture notes, Layout constraints). Every unit of ``make pnr`` has been laid out against them. Only the whole engine (``kfec_siso``), which is no longer laid out, was last tried under the earlier minimum delays of 0.78 ns in and -0.2 ns out, which counted on 0.58 ns of hold at every boundary that no unit guaranteed.
  - The port delays are taken from the edge at each unit's clock port, so the clock tree above the units must bring the clock ports of any two units within 0.30 ns of each other. That tree is in no layout, so the skew budget is not shown. Each unit also pays its own clock insertion delay as hold delay on every input path into a flop or an SRAM pin: 1.25 to 1.92 ns at the SRAM clock pins of ``kfec_llr_buf`` at the fast corner, which its hold repair meets with chains of delay cells of about 0.25 ns at the fast corner and 0.6 ns at the slow one.
  - ``kfec_llr_buf`` misses setup at the slow corner after two attempts, from a request input of the loader through its half select into an SRAM enable: -0.589 ns (commit 9df5907) and -0.488 ns with a smaller hold guard and margin (commit f9ca724), every net routed and every hold slack positive. The worst path holds 4.6 ns of hold delay cells beside 4.68 ns of input delay. ``kfec_turbo_mem`` misses after two attempts: the first stopped in clock-tree repair at the flow's limit of hold buffers (about a thousand SRAM inputs come straight from its ports), and the second (commit 6331e0a) routed every net with every slack positive but left one Metal5 short between a signal net and VSS. Registering the request inputs at the boundary of the LLR buffer and of the turbo memories, or taking the port delays from a clock sink of each unit (OpenSTA's ``-reference_pin``) under a tree that balances the sinks, would remove most of that delay. Neither was tried.
  - A unit may take 0.70 of the period on either side of a port, so a path between two units meets the clock only where the driving unit's part fits the 0.30 of the period that the receiving unit leaves for it. That holds for outputs driven from flops, and most are, but outputs decoded from inputs or from long logic, such as the loader's LLR-buffer requests from ``job_kill_i``, are not checked against it. Paths between units are timed together only in the synthesis of the whole top, without wires.
  - The engine goes as its four units, and all four close under the unit hold budget (commit f9ca724, figures in the README table). The whole engine was a miss after two attempts on the RTL of commit 1227fc5 (about 60,000 cells after placement): -0.019 ns of setup slack after global routing at best, and both attempts stopped in detailed routing with about 20,000 Metal2 shorts left (24,369 violations at best). The LDPC decoder, stopped at the same point, would have looked the same: 51,442, 18,448 and 15,352 violations after its first three passes, then 542 after the fourth and none after the fifteenth, so those two stops came too early to show that the engine does not converge. ``make drc-masters`` sorts the shorts of a report by cell master. The first report of the LDPC layout (after pass 5) held 9 Metal2 shorts on two cells, so no master pattern could be seen.
  - The LDPC decoder at 96 lanes has 386,064 cells after synthesis, past what this flow routes in a few hours on this machine. Its full-width wiring between the APP memory, the shifter and the lanes is timed only in that synthesis, with no wires (+6.07 ns slow after fanout buffering).
  - The LDPC cyclic shifter (``kfec_ldpc_shift``) goes alone at its full 96 lanes, beside the decoder at 16 lanes. It closes under the unit hold budget (commit f9ca724, figures in the README table). Its layout times it between ideal port delays taken from the synthesis of the 16-lane decoder (``make synth TOP=kfec_ldpc_dec LISTS=kfec_ldpc_dec PARAMS=MAX_Z=16``, commit d469753, whose decoder RTL main keeps), 3.12 ns before its inputs and 0.78 ns after its outputs (``syn/config.mk``). The full-width wiring from the APP memory through the shifter into the lanes is therefore timed only in synthesis of the whole decoder, with no wires.
* On the netlist of the whole top (``make gate``, commit 8b5428c), LDPC jobs run only the small codes of ``gate_ldpc`` (Z = 8 and Z = 13, about 3,000 cycles). The budget code (Z = 96) ran on the netlist of the whole top only in the ``busy_ldpc`` run of ``make power`` (44 of 50 code blocks completed by the end of its window), which reported no failed check but ends with its window and gives no verdict, so it is not a gate-level test of that code. The LDPC decoder's own netlist at 96 lanes has run under ``make power-ldpc``, 60,000 busy and 60,000 idle cycles replayed from the ports of ``tb_top``, with every compared output equal to the RTL's.
* The forward, backward and output parts of each engine spend more per trellis step than their radix-2 limits, a miss after two attempts, accepted. By ``make power`` on the whole top of commit 8b5428c (max-log mode) they spend 38.03, 46.76 and 85.70 pJ per step against limits of 17.42, 26.25 and 72.24 pJ, and the whole engine 221.93 pJ against 519.3 pJ, with 46.14 uJ per block against 74.24 uJ. The copies of the loop registers and the flops at the unit boundaries account for the rise of the forward and backward parts since commit 31bd2b6. On the netlist of commit 31bd2b6 (the reworked engines before their split, max-log mode) they spent 32.77, 29.59 and 92.00 pJ per step, the whole engine 205.47 pJ, the window LIFO 46.68 pJ against 254.58 pJ, and a block 43.40 uJ. The first attempt (release 1.1, commit 5f66847) spent 36.20, 35.00 and 97.16 pJ. The block meets its energy budget while three parts miss theirs. The split inside each part was not measured. The output unit, which still forms alpha of the odd step again from the LIFO entry with eight ``max*`` per pair, is the first place to look.
* The power figures are taken on the synthesized netlist before layout, so they have no clock tree and no wire load. OpenSTA does not use the annotation of the SRAM macros' output pins (1,738 pins in the turbo busy runs and 1,138 in ``busy_ldpc``, commit 8b5428c), so their net switching power is left out. In ``busy_ldpc`` two more output pins, not on a macro, are also below their simulated rate, and we have not traced them. Verilator counts one toggle too many on each net that is high when the window opens. The constant-pin list of ``make power`` matched no pin in any run, so its exclusion has never been exercised. The split by unit places unnamed cells by the named cells they feed, which is a heuristic. In ``make power-ldpc`` the decoder's netlist runs alone, with its unit clock gate outside it, and its data outputs are compared with the trace only while their valid is high, since the registers behind them are not reset.
* The recursion loops grow by half or more once placed, even in a unit of 13,000 cells whose loop register drives only its own loop. The alpha loop of ``kfec_siso_fwd`` takes 9.32 ns after synthesis and had 1.19 ns of setup slack after detailed placement, 0.03 ns after global routing and 0.881 ns once routed (``make pnr``, commit bd76cd8). The beta loop of ``kfec_siso_bwd`` takes 8.96 ns after synthesis, with 0.97, 0.05 and 0.617 ns of slack at the same steps. Laid out again under the unit hold budget (commit f9ca724) they close with 0.681 and 0.598 ns once routed, each time on the path from the loop register to its copy, which takes the same next value. Both units close, but with less than a nanosecond to spare at the slow corner.
* CI misses its half-hour aim. ``.ci/run`` on two cores (``taskset``), on a clean clone of commit 5cec5c7 with an empty ``HOME``, took 4,952 s (lint 188 s, elab 80 s, test 3,028 s, coverage 11 s, formal 335 s, mutants 1,310 s), 2,248 s inside the two-hour limit. The seven channel figures of 2,000 blocks take most of ``make test``.
* The LDPC decoder has 7.28 mm², nearly twice the turbo decoder. By ``make synth TOP=kfec_ldpc_dec LISTS=kfec_ldpc_dec`` (commit 577c509) the layer FIFO takes 1.45 mm² (21,600 flops), the APP memory 1.31 mm² (19,200 flops), the check messages 1.27 mm² (18,720 flops), the check-node lanes 1.21 mm², the decision copies 0.68 mm², the shifters 0.46 mm², control 0.33 mm², the edge signs 0.31 mm² with their three SRAM macros and the code tables 0.27 mm². A second read port of the APP memory with a second shifter, which would form the Q values again instead of keeping them in the layer FIFO, was not tried. By ``make power`` on the whole top the layer FIFO and the APP memory also draw two thirds of the decoder's busy power (73.6 and 63.3 of 204.8 mW), most of it in the read selects and write logic of their flop arrays, so they are where the energy per code block would be cut first.

Weaknesses
----------

* The window unit forms the NII read enable, an output of the engine, through logic from the forward unit's push-valid port and from the segment length. In the engine that path runs from a flop of the forward unit through the window unit to the NII memory, and it is the worst path of ``kfec_siso_win`` alone (+0.304 ns slow once routed under the unit hold budget, commit f9ca724, against +3.257 ns under the earlier constraints).
* Synthesis merges the backward unit's branch-metric output register with equal bits of the loop's two-step sums, so that register drives both the beta loop and the output unit. It is an input of the loop, not the loop register, but its far load lies on a loop-length path. The copies of the loop registers carry a reset that the loop registers do not, because otherwise synthesis merges each copy with its loop register.
* The LDPC scan of the HARQ gather also drives the loader's LLR-buffer request outputs through logic. From ``job_kill_i`` to ``ldr_llr_req_o`` this is about 4.2 ns of logic and the worst path of ``kfec_rate_recovery`` alone after synthesis (2.0 ns of slack). The read-beat ready to the DMA now comes from a flop.
* Every test runs with the LDPC decoder at 96 lanes. ``make lint`` also builds the top with ``LDPC_LANES`` at 16, and the decoder alone has been synthesized and laid out at 16 lanes, but ``make elab`` reads the top at 96 lanes only, and no simulation has run a table refused for a Z above the lane count.

* In a combine job the LLR gather and the HARQ gather share the 64-bit read port, 4,611 beats at K = 6,144 and rate 1/3, so the walk starts about 4,650 cycles into the block and the block takes 20,074 cycles to load, against 17,752 for new data (``make test TB=top TEST=loader_time``, budget 24,000).
* The window LIFO of each engine (32 entries of 124 bits) sits in flops, under the 4,096 bits from which the RAM wrapper uses a macro, with a clock gate per entry. The hard-decision copies, which sat in 12,789 flops for the same reason, are in two 512 x 16 macros, and ``kfec_turbo_mem`` has 2,816 cells, 496 flops and 18 SRAM macros in 1.68 mm² after ``make synth TOP=kfec_turbo_mem LISTS=kfec_turbo_dec`` (103,134 cells, 12,789 flops and 16 macros in 3.15 mm² before), with setup slack +5.68 ns at the slow corner with every fanout buffered, on the NII output path as before.
* Every natural-order read of the hard-decision copies reads both macros, and half of each read is dropped. The low bits of the three words of each copy from the split on are kept in 72 flops beside the RAM, and a reader must read its copy in natural order without gaps from where it starts, which ``kfec_turbo_mem_checker`` asserts and both readers do. ``tb_turbo_dec/hd_port_share`` always starts its reads at word 0, so a stream that starts past the split is exercised only at the top level (``dec_k40_1``), and in ``tb_top/dec_hd_port_share`` the CRC check waits for output reads only by chance. Since the engine rework its first-round check ran in the output's idle cycles and never waited, so the test now submits the K = 40 job 3,200 to 3,900 cycles after the K = 6,144 block reaches the decoder, over six rounds. The CRC check then waited for output reads in 7 of 10 seeds tried (430 to 439), two cycles with the committed seed 430.
* Each radix-4 engine with its log-MAP datapath has 94,854 cells and 1.26 mm² after ``make synth TOP=kfec_siso LISTS=kfec_turbo_dec`` at commit 1227fc5 (102,357 cells and 1.41 mm² at release 1.1), against 0.58 mm² and four 256x32 macros for a radix-2 engine. The output unit still forms alpha of the odd step from the LIFO entry with eight ``max*`` per pair. Storing it would add 70 bits to each entry and take the LIFO past the 4,096 bits from which the wrapper uses a macro.
* The two-bank staging RAM maps to two 2048x64 macros where the single RAM used three 4096x16, about 22 % more macro area by the wrapper's footprint table, for the same number of bits.
* A flat four-way compare would be exact in the radix-4 forward unit in max-log mode, so no max-log test can catch one. Two candidates of one state through different intermediate states lie at most 381 apart in max-log mode and 388 in log-MAP mode. ``make test TB=siso TEST=flat_bound`` computes these bounds over trellis paths from every start vector the design uses, and its directed max-log segment reaches 381, as does the search of ``tb_siso/largest_spread``. The bound is the testbench's own path analysis, checked against an integer optimisation outside the repository, not a formal proof. A flat compare applied to a copy of the forward unit as a deliberate test bug (``dv/tb_siso/flat_compare.sh``) fails eleven tests of ``tb_siso`` only (ten of the twelve ``logmap_*`` tests and ``largest_spread``), because ``max*`` with unequal entries is not associative. The exact bound from the tail vector is proved by ``tb_ref/ref_metric_bound``.
* Which table index a correction takes is counted by the step model of ``tb_siso`` on the engine's inputs, not by the engine, whose index logic sits inside functions. A log-MAP test there fails if an index was never taken in the forward or backward recursion or in a level of the output tree, but these counts are not cover points of ``make coverage``, and neither ``tb_turbo_dec`` nor the top level counts them. ``tb_siso/logmap_distinct`` runs tables of eight different entries at every shift, and three deliberate test bugs in a copy of the index logic (a shift one bit short, an index capped at 6, no carry for a negative difference) each fail it and at least nine other log-MAP tests of ``tb_siso``.
* Noiseless blocks decode to the same bits in both modes, so ``tb_turbo_dec/logmap_all_k`` does not tell the modes apart by itself, and neither do the log-MAP busy blocks of ``make power`` at their Eb/N0. The other log-MAP tests do, and ``make power`` counts each engine's busy cycles by the mode it holds.
* The initial value of the four table registers is checked by ``tb_top/reg_map`` and ``tb_top/logmap_reg_reset``, not by the shared register check of the mid-traffic reset tests. The descriptor fetch checker takes the descriptor's flags from inside the design, so its copy assertion is not independent of the fetch's own decode.
* ``kfec_ram_checker`` asserts that each word gate's enable matches the word written. That the gate passes exactly the next edge is checked only in ``tb_wrappers``, where each planted fault in a copy of the wrapper was caught.
* With the radix-4 engine a pair that does not permute never makes an extrinsic read and write meet in one cycle at the top level, because the engine's read-to-write latency keeps one parity. ``tb_top/audit_bad_qpp`` therefore passes without exercising the RAM checker's exemption for such pairs, which only ``tb_turbo_dec/bad_qpp`` exercises, by moving extrinsic writes onto same-cycle reads from the testbench.
* A combine job at E = E_MAX makes the loader, not the decoder, set the pace of back-to-back blocks. No target covers that case, and we have not measured it.
* The turbo, Viterbi and LDPC decoders take turns on the LLR buffer, so blocks of two decoders never decode at the same time.
* The transmit path takes one job at a time, and the encoding of block r + 1 waits for the rate matching of block r. No transmit throughput is specified.
* Every gated unit that takes the kill vector wakes on any kill bit, not only on a kill of a tag it holds, and the scheduler's clock runs whenever any DMA tag is busy. Both cost power while an aborted job drains, never correctness. The LDPC decoder's clock also runs while it holds a table buffer, from the claim of an LDPC job's table on, through the loading of its first code block.
* ``make gate`` runs the netlist in Verilator with zero delay and two values, and with our own models of the flops, latches and clock gates, because Verilator takes hours to build the library's table-based sequential cells 21,000 times. The models are checked against the library cells on random stimulus in Icarus (``tb_cells``), and only the check from unknown state runs the library's own flops.
* The clock-gate checker asserts that a unit reporting idle with no request at its inputs holds its outputs. With the gate closed in simulation, outputs driven straight from flops cannot change, so the check has force only for outputs decoded from state. The gating itself is checked by the whole suite, which runs on the gated clocks.
* A register-port manager that presents one half of a write and holds back the other keeps a Q-channel request waiting in REQUEST until the other half comes, because the port drains every accepted transfer before the decision. Jobs and the other ports run on meanwhile, and AXI4-Lite obliges the manager to send what it owes, so this is a wait on the manager rather than a hang of the block. ``tb_top/q_split_write`` sweeps split writes over the close, with halves up to five cycles apart and answers of up to 12 cycles, but always takes the write response in the cycle it is offered, so a held write whose response is held back across the close is not tested.
* ``tb_top/q_split_write`` takes the handshake offsets of a write in RUN from the design and holds the split writes to them, so a uniform change of the port's latency in RUN would pass it. It writes only ``COAL_TIMER`` and ``STAT_JOBS``, so a split doorbell or ``CTRL`` write held over the close, which must deny, is not tested, nor an SLVERR write, a read presented while a write is held, back-to-back writes or halves 0 or 4 cycles apart.
* ``tb_plat/cq_full_irq`` fills CQs of 2 and 4 entries with ``COAL_COUNT`` above their room. A filling entry that is also an error entry, one in the cycle of a ``IRQ_STATUS`` clear, one while ``CQ_DONE`` is already set, ``COAL_COUNT`` equal to the room, larger CQs and the ERROR state are not tested.
* Of the dropped-job count tests, those of single-block jobs cannot tell a unit that counts every block of the job from a correct one. ``ldpc_abort_cb_count_iterating`` takes its window from the length of the same block decoded at one and at eight iterations, because no LDPC cycle count is specified. ``abort_cb_count_random_*`` holds ``cb_count`` between bounds seen at the ports, whose upper bound assumes that the drop comes less than 2 x ``max_iter`` x K/4 cycles after the abort's write response, the least time a turbo block takes after its last LLR beat by the engine architecture. Each trial draws its abort cycle over a length measured in a separate run, so a draw can fall after the job's completion, in which case the entry is checked against the reference model instead.
* The queue scheduler and DMA proofs of ``make formal`` are bounded (depth 40, and 15 and 12 for the DMA tasks). That every job eventually completes is not proved, only that none completes twice or out of order. The Q-channel proof assumes that the register port drains within three cycles of closing, which is not proved for ``kfec_csr``. The loader proof cuts out the LLR gather and the walk and lets a write-back response arrive at any time, which only adds behaviour. The DMA proofs compile the flop RAMs with their word gates as write enables, so no proof covers the gated clocks themselves. The flop branch of the two RAM wrappers also repeats its word-gate array in both files, once more for the proofs' branch.
* Every deliberate test bug of ``dv/formal/planted_bugs.sh`` is caught, but the two in the QPP generator only by its helper assertions (``a_run_recursion`` and ``a_setup_state``), so no planted bug has been shown to break ``a_range`` or ``a_permutation`` themselves. The unreduced ``pi`` and the loader bug fail only the induction step, and neither gives a trace from reset within the proofs' depth of 3.
* For an ABORTED entry, and for a BUS_ERROR entry whose descriptor was read, ``cb_count`` and ``half_iters`` depend on timing, so the statistics tests check ``STAT_CBS`` and ``STAT_HALF_ITERS`` between bounds after such jobs. The decode output sees a kill in the cycle it rises and the transmit path a cycle later, so a decoded block handed over in that cycle does not count while an encoded block whose rate matching ends in it does. The exact counts are asserted in the checkers of both units against their own count of blocks, which restates the rule of the design. Only the assertion that a job never dropped reports every block, and the top-level tests ``abort_cb_count_*``, ``bus_err_cb_count``, ``tx_abort_cb_count``, ``cc_dec_abort_cb_count_*``, ``ldpc_abort_cb_count_*`` and ``cc_enc_abort_cb_count_*``, check it from outside.
* A ``CQ_HEAD`` written backwards, which is not a legal consumption, can fill the CQ without an entry and sets no bit, so a driver that does so can still wait for ever.
* Two rules of the interface specification have no test: a read burst and a write burst of one queue failing at the same edge (the write is recorded in ``ERR_ADDR`` and ``ERR_INFO``), and an abort that takes effect exactly five cycles before a completion entry's ``awvalid`` would rise (ABORTED, because the entry was not started when the abort took effect).
* Ten branches and eleven lines stay unhit in ``make coverage`` without exclusion, in the CI run of commit 5cec5c7. The list below was taken from the run of commit e63a09c, which left the same counts unhit:

  - The implied else of the convolutional encoder's hand-over wait, a branch only. We believe it unreachable but have not proved it.
  - The ``default`` arms of the register write decode and of the Q-channel state ``case``, a line and a branch each.
  - Arms that end in ``return`` inside functions, after which Verilator places their counters: one in ``kfec_qpp_agen`` (a line and a branch), the two saturation arms of the APP update in ``kfec_ldpc_cnu`` (four lines and two branches) and the wrap of the LDPC walk's next position in ``kfec_rr_ldpc_walk`` (two lines and a branch). ``tb_ldpc/test_codes`` requires APP writes at their limits, and every LDPC walk with E above N wraps, so these arms run in the tests.
  - The two arms of the walk's interlock that hold a read whose buffer word has a write pending, a line and a branch each. The read-modify-write of the walk takes two cycles and a parity word comes back no sooner than eight, so the interlock never fires, which the walk checker's assertion that no read meets a pending write also shows in every test.
  - The branch of the LDPC block control for a kill that arrives before the first iteration has ended while no decision copy is free. We have not shown whether it can be reached.
* The zero-syndrome stop of the LDPC decoder needs a whole iteration in which every check holds and no decision changes, so it stops one or more iterations after the decisions first form a codeword: 4.427 mean iterations against 2.857 with the CRC stop on the same 2,000 blocks at 3.135 dB (``make test TB=top TEST=fig_ldpc_et``).
* The LDPC decoder stalls a read of a block column that an earlier layer has still to write, with no forwarding, so a table order in which each layer first reads the column that the previous layer writes last costs the most cycles. Only the budget code's order is measured (``make test TB=ldpc TEST=throughput``).
* The layer proof of ``make formal`` (``ldpc_layer``) is bounded: depth 30 at nb = 4 with four circulants, and depth 22 with six circulants. It does not reach a whole iteration of a worst-case table, and an unbounded attempt did not finish. The shifter proof (``ldpc_shift``) is complete for every Z up to 96 and every shift.
* An LDPC code table costs the descriptor fetch its header read, then one cycle per entry written into the table buffer, two DMA latencies and a few cycles of checks. A look-ahead read of the next descriptor that was already requested is dropped and read again behind the table, which costs a second read of that descriptor. Its log-MAP table copy is then taken at the second read, as the interface specification states.
* A table buffer is released on a job's completion by the write response of its completion entry. A job dropped without an entry, behind a failed completion write of its queue, releases its buffer only when its last code block has decoded, which it still does because such jobs are not killed. The completion entry of a table-read bus error carries ``sw_tag`` zero, as every descriptor-fetch bus error does.
* ``tb_ldpc`` counts the iteration boundaries held by a CRC check and the stage-2 stalls of the LDPC decoder by reading its internal signals, so those two counts depend on the RTL's names. ``tb_ldpc/stall`` has no stage-2 stall with stage 1 full with its seed, so it passes on a copy whose stage 2 loads during a stall, which ``stall_mixed`` fails.
* ``tb_ldpc`` allows up to 16 cycles from an event that frees a table buffer to the buffer being free, and accepts a buffer freed as soon as the decoder accepts a job's last code block. The decisions of killed blocks are not compared, and the bits past K in the last decision word are not checked.
* The top-level LDPC cover points take each job's code table from the read bursts that continue at its table address after its descriptor. A BUS_ERROR on a table read completes with a zero ``sw_tag``, so ``ldpc_status.status.bus_error`` is hit only by bus errors of later transfers (``ldpc_bus_err_llr`` and ``ldpc_bus_err_harq``). The LDPC points were checked on the LDPC tests of ``tb_top`` run one by one with ``COVERAGE=1``, where each is hit, not in a whole ``make coverage``. In a HARQ chain only the last job's HARQ region is compared directly, the earlier ones through the next job's model. The combine phase of ``fig_ldpc_throughput`` uses fresh random HARQ buffers, and ``tb_top/ldpc_two_blocks`` uses a rate-1/2 Z = 87 table drawn in the test, since no committed code fits A = 2,000.
* The LDPC test codes are random placements in the families' shape, not optimised codes, and only the budget code (rate 1/2, Z = 96) has a frame-error figure. Code ``r56_z8`` has columns of weight 2, because no four-cycle-free shifts of weight 3 exist at that size.
* The LDPC rate recovery of the reference model is checked by hand-worked cases and by noiseless round trips, not against an independent model, because the NumPy models have no rate recovery.
* With the HARQ gather's forcing of block 0's filler positions to +31 removed in a copy of the tree (a deliberate test bug), ``ldpc_filler`` and ``ldpc_harq_chain`` still pass, because every combine there follows a job that wrote +31 at those positions. ``ldpc_filler_combine`` now combines over regions whose filler bytes are random (381 bytes that saturate to a value other than +31 in its 12 jobs), and the write-back it checks holds +31 there. On that copy it failed on ``a_ldpc_gather_words`` and, with that stop suppressed, on the output and HARQ bytes of every job. That run came before the gather's read-beat ready moved to a flop, and it has not been repeated since. The gather assertion ``a_ldpc_gather_words`` of ``kfec_rr_harq_checker`` checks the forcing in every test.
* Mutant ``ldpc-02`` (the bit count of the first byte fed to the early-termination CRC) survived ``tb_ldpc`` when no test there had a CRC-mode block whose filler count is not a multiple of 8. The top-level tests ``ldpc_filler``, ``ldpc_crc_stop`` and ``ldpc_multi_block`` kill it, and its row names them. ``tb_ldpc/crc_filler`` now runs CRC-mode blocks with every filler residue mod 8, with the TB CRC and with CB CRC24B, and it fails on a copy of the design with ``ldpc-02`` applied (seed 17, from the first block with F mod 8 = 1). Mutant ``ldpc_fetch-01`` (a header-check result after reset) changed nothing that the descriptor fetch uses, and is killed by the assertion ``a_header_check_timing`` of ``kfec_desc_fetch_checker``, added for it.
* Mutant ``tx-03`` survives and is waived. The flag it changes only gates the encoders' ready, which both encoders ignore while a job is dropped, and the drop lasts until the flag is clear again. eqy finds no proof, because it starts unmatched flops at arbitrary values. An SBY proof at reduced sizes (``dv/mutants/eqy/tx-03.sby``) shows that the changed flag never differs from the real one while a block waits for an encoder outside a drop, which is the invariant the argument rests on. Neither ``make mutants`` nor ``make mutants-equivalence`` runs that proof.
