Known issues
============

Each line is a target not met or not measured, or a weakness we found. Every feature of the requirements is built. A failing test stays in its ``tests.txt`` and is listed in ``dv/known_failures.txt`` as well, so that it runs and reports without failing CI. One test fails at present.

Failing tests
-------------

* ``tb_top/audit_bad_qpp`` runs turbo jobs whose ``f1`` and ``f2`` pass the descriptor check without giving a permutation. The specification accepts such a pair with undefined output, and the job must still complete. The turbo decoder then reads and writes one address of its memory in one cycle, which the bound RAM checker treats as an error and stops the simulation. The QPP checker already holds its permutation and bank checks only for a pair that permutes, but the RAM checker has no such condition, and Verilator switches assertions off only as a whole, not per instance. With every assertion off (``tb_top/audit_bad_qpp_ports``) the same jobs complete with a proper entry, nothing outside their buffers is written, and the jobs after them are bit-exact, so we take the design to be right and the checker to be too strict for this case.

Targets not met or not measured
-------------------------------

* The whole top misses its clock before placement. ``make synth TOP=kfec_top LISTS=kfec_top`` gives 264,716 cells with 70 SRAM macros and 11.13 mm², with setup slack -10.33 ns at the slow corner (796 endpoints) and hold slack -0.70 ns slow and -0.25 ns fast, mostly on SRAM macro inputs. Every failing setup path runs through a net that is not buffered before placement. Three of them also carry real logic depth and are the first candidates for a register stage: the kill vector from the queue scheduler (about 300 loads) into the transmit path's job start and its 8-bit TB CRC update, the register port's read address (439 loads) into the read-data mux, and the Viterbi step enable (948 loads) into the ACS metrics. No placement of the whole top was run, so the slack after buffering is not known, and no RTL change was made for these paths.
* ``make pnr`` lays the block out unit by unit, because the top has about 265,000 cells and no size parameter would bring it under 40,000 (``kfec_turbo_dec`` alone has 33,500 cells at full size, mostly logic that does not shrink with K). Only ``kfec_irq`` has been routed: 1,922 nets, no router DRC violation, setup +7.35 ns slow and +9.55 ns fast, hold +0.46 ns slow and +0.19 ns fast. ``kfec_turbo_dec`` reached +4.23 ns setup and +0.20 ns hold after clock-tree synthesis, which closes the -0.25 ns synthesis hold on the SRAM inputs, but its first layout failed in global routing with the overflow stuck near 37,000, nearly all of it inside SRAM macro footprints that show no horizontal routing capacity. ``kfec_dma_wr`` reached +2.66 ns setup and +0.20 ns hold after clock-tree synthesis, and its detailed routing had not converged when we stopped. The other ten units have not been laid out, and KLayout DRC and LVS were not run.
* The synthesized netlist leaves reset from unknown state with every control output known (``make gate``, Icarus), but the end-to-end turbo decode and encode test on the netlist has not run, because Verilator did not finish building the 265,000-cell netlist with the top-level testbench.
* The idle-power figure (``make power``, 1.92 %, under the 5 % target) is taken on the synthesized netlist before layout, so it has no clock tree and no wire load. Its activity comes from RTL simulation, which names 20,903 of the 21,072 flop outputs, every port, every gated clock and the SRAM outputs. OpenSTA propagates the activity of the remaining nets, about 150,000 combinational outputs among them.
* CI took 54 minutes on eight cores in its last run (``make test`` 22 minutes, ``make coverage`` 21, ``make mutants`` 7, ``make formal`` 4), above the half-hour aim. The machine was shared, with a load average near 20, and the tests that both runs share took 2.2 times as long in total as in the run before. ``make test`` and ``make coverage`` each end with ``fig_fer``, which starts as soon as ``tb_top`` is built, so their wall time is that test's. In ``make test`` it took 1,150 s of its 1,200 s limit, so a busier machine can fail it by time-out.

Weaknesses
----------

* The loader has one write port and one read port into the LLR input buffer, so the clear, the HARQ gather and the write-back each take 2K + 12 cycles. A K = 6,144 block takes about 43,100 cycles to load, inside the 49,890-cycle decode but with less margin than planned. With CRC early termination at high SNR the loader, not the decoder, sets the throughput.
* The turbo decoder and the Viterbi decoder take turns on the LLR buffer, so a turbo block and a convolutional block never decode at the same time.
* The transmit path takes one job at a time, and the encoding of block r + 1 waits for the rate matching of block r. No transmit throughput is specified.
* Every gated unit that takes the kill vector wakes on any kill bit, not only on a kill of a tag it holds, and the scheduler's clock runs whenever any DMA tag is busy. Both cost power while an aborted job drains, never correctness.
* The clock-gate checker asserts that a unit reporting idle with no request at its inputs holds its outputs. With the gate closed in simulation, outputs driven straight from flops cannot change, so the check has force only for outputs decoded from state. The gating itself is checked by the whole suite, which runs on the gated clocks.
* A register-port manager that presents a write address and never its data keeps a Q-channel request waiting in REQUEST. The 8-cycle answer bound assumes the data comes no later than the cycle after the address, and the tests always present both together.
* The queue scheduler and DMA proofs of ``make formal`` are bounded (depth 40, and 15 and 12 for the DMA tasks). That every job eventually completes is not proved, only that none completes twice or out of order. The Q-channel proof assumes that the register port drains within three cycles of closing, which is not proved for ``kfec_csr``. The loader proof cuts out the LLR gather and the walk and lets a write-back response arrive at any time, which only adds behaviour.
* For an ABORTED entry, and for a BUS_ERROR entry whose descriptor was read, ``cb_count`` and ``half_iters`` depend on timing, so the statistics tests check ``STAT_CBS`` and ``STAT_HALF_ITERS`` between bounds after such jobs.
* Five branch points stay unhit in ``make coverage`` without exclusion: the wait arm of both encoders at the block hand-over (we believe it unreachable but have not proved it), the ``default`` arms of the register write decode and of the Q-channel state ``case``, an implied else in ``kfec_rx_output``, and an ``if`` arm in ``kfec_qpp_agen`` that ends in ``return``, after which Verilator places its counter.
* Mutant ``tx-03`` survives and is waived. The flag it changes only gates the encoders' ready, which both encoders ignore while a job is dropped, and the drop lasts until the flag is clear again. eqy finds no proof, because it starts unmatched flops at arbitrary values. An SBY proof at reduced sizes (``dv/mutants/eqy/tx-03.sby``) shows that the changed flag never differs from the real one while a block waits for an encoder outside a drop, which is the invariant the argument rests on. Neither ``make mutants`` nor ``make mutants-equivalence`` runs that proof.
