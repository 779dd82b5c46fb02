Known issues
============

Each line is a target not met or not measured, or a weakness we found. Every feature of the requirements is built. A failing test stays in its ``tests.txt`` and is listed in ``dv/known_failures.txt`` as well, so that it runs and reports without failing CI. No test fails at present.

Targets not met or not measured
-------------------------------

* The whole top has not been placed, so its timing after layout is not known. After synthesis (``make synth TOP=kfec_top LISTS=kfec_top``) it has 266,867 cells with 70 SRAM macros and 11.14 mm². With every fanout buffered and no wires, setup slack is +5.97 ns at the slow corner and +6.13 ns at the fast one. Unbuffered, as synthesis leaves it, the slow corner shows -9.13 ns, all of it on nets with hundreds of loads. Hold slack is -0.70 ns slow and -0.25 ns fast before clock-tree synthesis, on SRAM macro inputs, which the flow's hold repair closes in the unit layouts. The one path with real depth, from the queue scheduler's kill vector through the transmit path's job start into its TB CRC (-6.75 ns after buffering), was cut by starting a transmit job from its state register a cycle after the launch decision.
* The layout is a miss after two attempts. ``make pnr`` lays the block out unit by unit, because the top has about 267,000 cells and no size parameter would bring it under 40,000 (``kfec_turbo_dec`` alone has 33,500 cells at full size, mostly logic that does not shrink with K). Every figure below comes from ``syn/config.mk`` and ``syn/constraint.sdc`` as committed, and the RTL of every unit below is unchanged at the current commit. KLayout DRC and LVS were not run.

  - Routed with no router DRC violation and no negative slack at either corner: ``kfec_irq`` (1,920 nets, setup +8.27 ns slow and +9.90 ns fast, hold +0.44 ns and +0.19 ns), ``kfec_desc_fetch`` (6,132 nets, setup +7.45 and +9.58 ns, hold +0.47 and +0.17 ns) ``kfec_power_ctrl`` (75 nets, setup +5.93 and +6.11 ns, hold +0.49 and +0.20 ns) and ``kfec_queue_sched`` (10,745 nets, setup +2.64 and +5.07 ns, hold +0.30 and +0.19 ns).
  - ``kfec_llr_buf`` (36 SRAM macros, 8,296 cells) routes all 8,418 nets with no router DRC violation and closes hold (+0.48 ns slow, +0.20 ns fast), but misses setup at the slow corner by 0.070 ns (+4.54 ns fast). The failing path runs from a macro's read data through the bank and half select straight to the output port, against an output delay of 30 % of the clock. A register on the read data would close it and add a cycle to the loader's read.
  - ``kfec_turbo_dec`` (20 SRAM macros) failed global routing in the first attempt. The global router closes its top layer over any macro that blocks the layer below it, so with Metal5 as the top layer nothing could cross a macro. Routing up to TopMetal1 over units with macros, a 40 by 60 um macro halo and a 40 um pitch for the Metal5 stripes over the macros brought the overflow to zero. Clock-tree synthesis left +3.77 ns of setup slack and inserted 768 hold buffers on the SRAM inputs. Detailed routing did not finish in this attempt: after more than an hour it still had 19,876 violations in its second pass.
  - ``kfec_viterbi``, ``kfec_dma_rd``, ``kfec_rate_recovery`` and ``kfec_dma_wr`` were in detailed routing or earlier when we stopped. ``kfec_csr``, ``kfec_tx_path`` and ``kfec_rx_output`` have not been laid out.
* The idle-power figure (``make power``, 1.92 %, under the 5 % target) is taken on the synthesized netlist before layout, so it has no clock tree and no wire load. Its activity comes from RTL simulation of the same commit, matched by name to 22,882 of the 268,029 named nets of the netlist, and OpenSTA propagates the activity of the others.
* CI took 39 minutes on eight cores in its last full run of ``.ci/run`` on a clean clone (``make lint`` 34 s, ``make elab`` 8 s, ``make test`` 715 s, ``make coverage`` 990 s, ``make formal`` 263 s, ``make mutants`` 355 s), above the half-hour aim and above the ten-minute aim for lint, test and elab. The machine was shared, with a load average between 6 and 16. ``make test`` and ``make coverage`` each end with ``fig_fer``, the 2,000-block frame-error-rate figure, which alone runs for several minutes and starts as soon as the top-level testbench is built.

Weaknesses
----------

* In a combine job the LLR gather and the HARQ gather share the 64-bit read port, 4,611 beats at K = 6,144 and rate 1/3, so the walk starts about 4,650 cycles into the block and the block takes 20,074 cycles to load, against 17,752 for new data (``loader_time``, budget 24,000). The clear takes 1,536 cycles and the write-back 3,084.
* The turbo decoder and the Viterbi decoder take turns on the LLR buffer, so a turbo block and a convolutional block never decode at the same time.
* The transmit path takes one job at a time, and the encoding of block r + 1 waits for the rate matching of block r. No transmit throughput is specified.
* Every gated unit that takes the kill vector wakes on any kill bit, not only on a kill of a tag it holds, and the scheduler's clock runs whenever any DMA tag is busy. Both cost power while an aborted job drains, never correctness.
* ``make gate`` runs the netlist in Verilator with zero delay and two values, and with our own models of the flops, latches and clock gates, because Verilator takes hours to build the library's table-based sequential cells 21,000 times. The models are checked against the library cells on random stimulus in Icarus (``tb_cells``), and only the check from unknown state runs the library's own flops.
* The clock-gate checker asserts that a unit reporting idle with no request at its inputs holds its outputs. With the gate closed in simulation, outputs driven straight from flops cannot change, so the check has force only for outputs decoded from state. The gating itself is checked by the whole suite, which runs on the gated clocks.
* A register-port manager that presents a write address and holds back its data keeps a Q-channel request waiting in REQUEST until the data comes, because the port drains every accepted transfer before the decision. Jobs and the other ports run on meanwhile, and AXI4-Lite obliges the manager to send the data it owes, so this is a wait on the manager rather than a hang of the block. The 8-cycle answer bound assumes the data comes no later than the cycle after the address, and the tests always present both together.
* The queue scheduler and DMA proofs of ``make formal`` are bounded (depth 40, and 15 and 12 for the DMA tasks). That every job eventually completes is not proved, only that none completes twice or out of order. The Q-channel proof assumes that the register port drains within three cycles of closing, which is not proved for ``kfec_csr``. The loader proof cuts out the LLR gather and the walk and lets a write-back response arrive at any time, which only adds behaviour.
* For an ABORTED entry, and for a BUS_ERROR entry whose descriptor was read, ``cb_count`` and ``half_iters`` depend on timing, so the statistics tests check ``STAT_CBS`` and ``STAT_HALF_ITERS`` between bounds after such jobs.
* Five branch points stay unhit in ``make coverage`` without exclusion: the wait arm of both encoders at the block hand-over (we believe it unreachable but have not proved it), the ``default`` arms of the register write decode and of the Q-channel state ``case``, an implied else in ``kfec_rx_output``, and an ``if`` arm in ``kfec_qpp_agen`` that ends in ``return``, after which Verilator places its counter.
* Mutant ``tx-03`` survives and is waived. The flag it changes only gates the encoders' ready, which both encoders ignore while a job is dropped, and the drop lasts until the flag is clear again. eqy finds no proof, because it starts unmatched flops at arbitrary values. An SBY proof at reduced sizes (``dv/mutants/eqy/tx-03.sby``) shows that the changed flag never differs from the real one while a block waits for an encoder outside a drop, which is the invariant the argument rests on. Neither ``make mutants`` nor ``make mutants-equivalence`` runs that proof.
