Known issues
============

Each line is a target not met or not measured, or a weakness we found. Every feature of the requirements is built. A failing test stays in its ``tests.txt`` and is listed in ``dv/known_failures.txt`` as well, so that it runs and reports without failing CI. No test fails at present.

Targets not met or not measured
-------------------------------

* The whole top has not been placed, so its timing after layout is not known. After synthesis (``make synth TOP=kfec_top LISTS=kfec_top``, netlist of commit bd51889) it has 441,046 cells, 31,917 flops and 79 SRAM macros in 13.03 mm². With every fanout buffered and no wires, setup slack is +5.01 ns at the slow corner and +6.13 ns at the fast one. Unbuffered, as synthesis leaves it, the slow corner shows -38.6 ns, all of it on nets with thousands of loads that the flow buffers in placement. Hold slack is -0.71 ns slow and -0.26 ns fast before clock-tree synthesis, on flop-to-SRAM-input paths. The flow's hold repair closed such paths in every routed unit except ``kfec_viterbi``.
* The layout is not closed. ``make pnr`` lays the block out unit by unit, because the top has 441,000 cells and no size parameter would bring it under 40,000, and the turbo decoder, with two engines of 102,357 cells each, goes as its engine (``kfec_siso``) and its memories (``kfec_turbo_mem``). Every figure comes from ``syn/config.mk`` and ``syn/constraint.sdc`` as committed, on RTL that elaborates to the same design as the current commit for each unit, apart from the VERSION constant of ``kfec_csr``. The units that closed are in the README's layout table. KLayout DRC and LVS were not run.

  - ``kfec_viterbi`` is a miss after its third attempt, which spread it over a larger core (``CORE_UTILIZATION`` 25 and ``PLACE_DENSITY`` 0.42 for this unit in ``syn/config.mk``) at four router threads. It routed with every net connected and no router DRC violation (23,660 nets, 23,646 cells in 327,476 um² and 2 SRAM macros) and meets setup (+4.21 ns slow, +5.44 ns fast), but misses hold by 0.190 ns at the slow corner and 0.047 ns at the fast corner, from the ACS decision flops straight into the survivor SRAM's data inputs. The flow's hold repair ran after clock-tree synthesis with a margin of 0.2 ns; the routed clock tree adds skew that it did not see. A hold buffer on those 64 data inputs, or a larger hold margin for this unit, is the likely fix, and neither was tried.
  - ``kfec_siso``, ``kfec_turbo_mem``, ``kfec_llr_buf`` and ``kfec_rate_recovery`` are the units of the radix-4 decoder and its loader. Their first attempt did not finish. The second attempt ran on the final RTL of each unit, at most two layouts at a time with three to five router threads each. ``kfec_llr_buf`` closed, and the other three are misses after this second attempt:

    - ``kfec_turbo_mem`` (2,816 cells and 18 SRAM macros) routed every net with no router DRC violation after its antenna repair, but the flow's final report stopped on a failed connectivity check of ``VSS`` (PSM-0069), from fill cells in rows that the power grid does not reach between the macros. No routed timing was reported. A floorplan that places the macros in fewer columns, or a core sized to the macros with straps over every row, is the likely fix.
    - ``kfec_siso`` (102,357 cells with the log-MAP datapath, 64,275 nets after placement) had not finished detailed routing when these figures were taken, with 50,940 violations after its second pass (82,736 after the first). Global routing had no overflow. After global routing the slow corner showed setup slack of -0.00 ns on one endpoint and no hold violation. That endpoint closes the backward unit's beta recursion, from the window-start flag ``pair_first_s3``, which placement buffered four times, through 35 gates to the end-beta register, 15.5 ns in all. Synthesis alone timed the engine at +5.63 ns with ideal wires, so the recursion loop sits at the edge of the clock once placed. Closing the unit needs work on that loop, for example a local copy of the flag for each group of states, not only more routing time.
    - ``kfec_rate_recovery`` routed every net (30,065) with no router DRC violation and no antenna violation, in 29,535 cells of 431,655 um² and 2 SRAM macros. Setup is met (+0.492 ns slow, +3.968 ns fast, from the kill input to the LLR-buffer request), but hold misses by 0.054 ns at the slow corner and 0.005 ns at the fast corner, from the staging word register into the address of a 2048x64 staging macro, the same kind of flop-to-SRAM-input path as in ``kfec_viterbi``.
* ``make gate`` on the netlist of the current design passed ``tb_cells`` and the four top-level tests on the netlist in Verilator, but its ``tb_gate`` check from unknown state failed in that run, because Icarus does not read the named assignment pattern in which ``kfec_pkg`` then gave the table registers' reset value. The value is now a concatenation, and ``tb_gate`` passed when run again alone with the same commands on the same netlist, not by a second whole ``make gate``. The RTL has changed since only in the form of the table reset value, in a branch of the RAM wrappers that only the formal proofs compile, and in the way the wrappers write their macro instances, which Yosys elaborates to the same design.
* The power figures (``make power``) are taken on the synthesized netlist before layout, so they have no clock tree and no wire load. Registers and named nets get their activity from RTL simulation of the same commit (34,677 nets matched by name), every clock-gate output gets two toggles per enabled cycle counted in that simulation, and OpenSTA propagates the activity of everything else. The combinational logic of the engines is therefore estimated, not simulated, and no gate-level activity was used to check that estimate. OpenSTA passes no activity through the SRAM macros, so their 1,081 read-data pins and the logic behind them count as idle, and every figure is low by an amount we have not measured. The split by unit places the 408,811 unnamed cells by the named cells they feed, which is a heuristic.
* The energy per block misses its budget after two attempts. A K = 6,144 block at eight fixed iterations takes 128.5 uJ in max-log mode (328.4 mW busy over 25,072.5 cycles), against 84.2 uJ for release 1.0 measured again from its own commit by the same method (108.1 mW over 49,922.5 cycles), and 221.9 uJ in log-MAP mode (``make power``). The first attempt moved the hard-decision copies into SRAM macros (turbo memories from 63.8 to 17.4 mW) and gave every flop array a clock gate per word (window LIFOs from 63.9 to 29.7 mW), but it came with the log-MAP datapath, whose lookup logic toggled in both modes, and measured 226.7 uJ (commit e0b0a05). The second attempt isolates the lookup in max-log mode and keeps the NII compression still outside its store cycles, which took the engines from 520.1 to 268.8 mW. With the hard-decision macros but neither the word gates nor the engines' log-MAP datapath (commit b9aca9c), the design took 88.9 uJ. The engines take 82 % of busy power in max-log mode: the output unit 91.5 mW, the backward and forward units 72.2 and 69.8 mW, against 45.4, 26.1 and 24.8 mW before the log-MAP datapath. The output unit's two eight-way trees per step, which are now ``max*`` trees with three-input sums, and the folded second-level compare are the next places to look; the per-unit split is in the README.
* CI misses its half-hour aim in both measured runs, each of a clean clone with an empty ``HOME``. On eight cores (commit bac429e) ``.ci/run`` took 2,303 s while two layouts ran beside it with eight router threads, and the mutants alone took 1,115 s, against 489 s in a run beside lighter load. On two of the eight cores (commit 8db25f5, ``taskset``, with every other process held on the other six) it took 4,066 s, of which ``make test`` took 2,388 s and the mutants 1,240 s. Both runs stay inside the two-hour limit. We have not measured an eight-core run on an otherwise idle machine for this design.

Weaknesses
----------


* In a combine job the LLR gather and the HARQ gather share the 64-bit read port, 4,611 beats at K = 6,144 and rate 1/3, so the walk starts about 4,650 cycles into the block and the block takes 20,074 cycles to load, against 17,752 for new data (``make test TB=top TEST=loader_time``, budget 24,000).
* The window LIFO of each engine (32 entries of 124 bits) sits in flops, under the 4,096 bits from which the RAM wrapper uses a macro, with a clock gate per entry. The hard-decision copies, which sat in 12,789 flops for the same reason, are in two 512 x 16 macros, and ``kfec_turbo_mem`` has 2,816 cells, 496 flops and 18 SRAM macros in 1.68 mm² after ``make synth TOP=kfec_turbo_mem LISTS=kfec_turbo_dec`` (103,134 cells, 12,789 flops and 16 macros in 3.15 mm² before), with setup slack +5.68 ns at the slow corner with every fanout buffered, on the NII output path as before.
* Every natural-order read of the hard-decision copies reads both macros, and half of each read is dropped. The low bits of the three words of each copy from the split on are kept in 72 flops beside the RAM, and a reader must read its copy in natural order without gaps from where it starts, which ``kfec_turbo_mem_checker`` asserts and both readers do. ``tb_turbo_dec/hd_port_share`` always starts its reads at word 0, so a stream that starts past the split is exercised only at the top level (``dec_k40_1``), and in ``tb_top/dec_hd_port_share`` the CRC check waited only two cycles for output reads.
* Each radix-4 engine with its log-MAP datapath has 102,357 cells and 1.41 mm² after ``make synth TOP=kfec_siso LISTS=kfec_turbo_dec`` (76,207 cells and 1.07 mm² in max-log form), against 0.58 mm² and four 256x32 macros for a radix-2 engine.
* The two-bank staging RAM maps to two 2048x64 macros where the single RAM used three 4096x16, about 22 % more macro area by the wrapper's footprint table, for the same number of bits.
* A flat four-way compare would be exact in the radix-4 forward unit in max-log mode, so no max-log test can catch one. Two candidates of one state through different intermediate states lie at most 381 apart in max-log mode and 388 in log-MAP mode. ``make test TB=siso TEST=flat_bound`` computes these bounds over trellis paths from every start vector the design uses, and its directed max-log segment reaches 381, as does the search of ``tb_siso/largest_spread``. The bound is the testbench's own path analysis, checked against an integer optimisation outside the repository, not a formal proof. A flat compare applied to a copy of the forward unit as a deliberate test bug (``dv/tb_siso/flat_compare.sh``) fails ten log-MAP tests only, because ``max*`` with unequal entries is not associative. The exact bound from the tail vector is proved by ``tb_ref/ref_metric_bound``.
* Which table index a correction takes is counted by the step model of ``tb_siso`` on the engine's inputs, not by the engine, whose index logic sits inside functions. A log-MAP test there fails if an index was never taken in the forward or backward recursion or in a level of the output tree, but these counts are not cover points of ``make coverage``, and neither ``tb_turbo_dec`` nor the top level counts them. ``tb_siso/logmap_distinct`` runs tables of eight different entries at every shift, and three deliberate test bugs in a copy of the index logic (a shift one bit short, an index capped at 6, no carry for a negative difference) each fail it and at least nine other log-MAP tests of ``tb_siso``.
* Noiseless blocks decode to the same bits in both modes, so ``tb_turbo_dec/logmap_all_k`` does not tell the modes apart by itself, and neither do the log-MAP busy blocks of ``make power`` at their Eb/N0. The other log-MAP tests do, and ``make power`` counts each engine's busy cycles by the mode it holds.
* The initial value of the four table registers is checked by ``tb_top/reg_map`` and ``tb_top/logmap_reg_reset``, not by the shared register check of the mid-traffic reset tests. The descriptor fetch checker takes the descriptor's flags from inside the design, so its copy assertion is not independent of the fetch's own decode.
* ``kfec_ram_checker`` asserts that each word gate's enable matches the word written. That the gate passes exactly the next edge is checked only in ``tb_wrappers``, where each planted fault in a copy of the wrapper was caught.
* With the radix-4 engine a pair that does not permute never makes an extrinsic read and write meet in one cycle at the top level, because the engine's read-to-write latency keeps one parity. ``tb_top/audit_bad_qpp`` therefore passes without exercising the RAM checker's exemption for such pairs, which only ``tb_turbo_dec/bad_qpp`` exercises, by moving extrinsic writes onto same-cycle reads from the testbench.
* A combine job at E = E_MAX makes the loader, not the decoder, set the pace of back-to-back blocks. No target covers that case, and we have not measured it.
* The turbo decoder and the Viterbi decoder take turns on the LLR buffer, so a turbo block and a convolutional block never decode at the same time.
* The transmit path takes one job at a time, and the encoding of block r + 1 waits for the rate matching of block r. No transmit throughput is specified.
* Every gated unit that takes the kill vector wakes on any kill bit, not only on a kill of a tag it holds, and the scheduler's clock runs whenever any DMA tag is busy. Both cost power while an aborted job drains, never correctness.
* ``make gate`` runs the netlist in Verilator with zero delay and two values, and with our own models of the flops, latches and clock gates, because Verilator takes hours to build the library's table-based sequential cells 21,000 times. The models are checked against the library cells on random stimulus in Icarus (``tb_cells``), and only the check from unknown state runs the library's own flops.
* The clock-gate checker asserts that a unit reporting idle with no request at its inputs holds its outputs. With the gate closed in simulation, outputs driven straight from flops cannot change, so the check has force only for outputs decoded from state. The gating itself is checked by the whole suite, which runs on the gated clocks.
* A register-port manager that presents a write address and holds back its data keeps a Q-channel request waiting in REQUEST until the data comes, because the port drains every accepted transfer before the decision. Jobs and the other ports run on meanwhile, and AXI4-Lite obliges the manager to send the data it owes, so this is a wait on the manager rather than a hang of the block. The 8-cycle answer bound assumes the data comes no later than the cycle after the address, and the tests always present both together.
* The queue scheduler and DMA proofs of ``make formal`` are bounded (depth 40, and 15 and 12 for the DMA tasks). That every job eventually completes is not proved, only that none completes twice or out of order. The Q-channel proof assumes that the register port drains within three cycles of closing, which is not proved for ``kfec_csr``. The loader proof cuts out the LLR gather and the walk and lets a write-back response arrive at any time, which only adds behaviour. The DMA proofs compile the flop RAMs with their word gates as write enables, so no proof covers the gated clocks themselves. The flop branch of the two RAM wrappers also repeats its word-gate array in both files, once more for the proofs' branch.
* For an ABORTED entry, and for a BUS_ERROR entry whose descriptor was read, ``cb_count`` and ``half_iters`` depend on timing, so the statistics tests check ``STAT_CBS`` and ``STAT_HALF_ITERS`` between bounds after such jobs.
* Six branches and five lines stay unhit in ``make coverage`` without exclusion (CI run of commit 8db25f5):

  - The implied else of the convolutional encoder's hand-over wait, a branch only. We believe it unreachable but have not proved it.
  - The ``default`` arms of the register write decode and of the Q-channel state ``case``, a line and a branch each.
  - An ``if`` arm in ``kfec_qpp_agen`` that ends in ``return``, after which Verilator places its counter, a line and a branch.
  - The two arms of the walk's interlock that hold a read whose buffer word has a write pending, a line and a branch each. The read-modify-write of the walk takes two cycles and a parity word comes back no sooner than eight, so the interlock never fires, which the walk checker's assertion that no read meets a pending write also shows in every test.
* Mutant ``tx-03`` survives and is waived. The flag it changes only gates the encoders' ready, which both encoders ignore while a job is dropped, and the drop lasts until the flag is clear again. eqy finds no proof, because it starts unmatched flops at arbitrary values. An SBY proof at reduced sizes (``dv/mutants/eqy/tx-03.sby``) shows that the changed flag never differs from the real one while a block waits for an encoder outside a drop, which is the invariant the argument rests on. Neither ``make mutants`` nor ``make mutants-equivalence`` runs that proof.
