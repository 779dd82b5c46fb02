Test plan
=========

We verify the block against one transaction-level reference model, written from the specification and the interface specification without reading the RTL. Expected values come from that model, from NumPy models written independently from the same documents, or from the data that was sent. Where the model and the design disagree, the specification decides which one is fixed.

Every testbench is class-based SystemVerilog run in Verilator with assertions on, from random initial state (``+verilator+rand+reset+2``), on fixed seeds. Each test has a cycle watchdog, prints what it compared, and passes only when it compared real outputs. ``make test`` runs every line of every ``dv/tb_*/tests.txt``.

Reference model
---------------

The package ``kfec_ref_pkg`` (``dv/ref``) holds bit-true classes for:

- the CRC and segmentation
- the turbo and convolutional encoders
- rate matching, and rate recovery with HARQ combining
- the windowed turbo decoder with its fixed point and NII
- the Viterbi decoder
- descriptor validation and whole jobs
- a seeded BPSK/AWGN channel with the test demodulator
- the LDPC code table, an LDPC encoder by GF(2) elimination, the layered min-sum decoder and LDPC rate recovery

The model uses exact integers and asserts the specification's metric bounds, so a breach of a bound fails the test that caused it. ``dv/tb_ref`` checks the model against known answers and against NumPy implementations (``dv/ref/check_model.py``, ``dv/tb_ref/check_viterbi.py``).

Testbenches
-----------

==================  ===================================================================================
testbench           what it checks
==================  ===================================================================================
``tb_top``          the whole block at its ports, in the environment listed below
``tb_turbo_dec``    the turbo decoder core against the model, decision by decision and half-iteration count, fed by a model of the decoder side of the LLR buffer. It also checks the QPP generators at one and two addresses per cycle, and interleaver pairs outside the table with and without a permutation.
``tb_siso``         one radix-4 engine over whole segments against a step-by-step model of the specification's recursions, built from the branch and tail functions of the reference model. Every extrinsic and decision is compared, with and without NII read back, over both codes, input gaps, full-scale inputs, and clears and resets in flight.
``tb_viterbi``      the Viterbi decoder against the model, bit by bit
``tb_ldpc``         the LDPC decoder against the model, decision by decision and iteration count, fed through the real LLR buffer, with the descriptor fetch's table ports and the output unit played by the testbench
``tb_dma``          gather and scatter at any byte address and length, bus errors, kill, descriptor fetch and validation
``tb_plat``         registers, queue states, dispatch, completion order, interrupts
``tb_power``        the power controller alone: accept and exit, deny on each work flag, the drain of the register port, a doorbell at the last open edge, ``qactive_o``, and random work, port traffic and request timing
``tb_wrappers``     the RAM wrappers in flop and macro-tiled forms, the clock gate and the synchronizers
``tb_ref``          the reference model itself
``tb_gate``         the whole block from reset, with every control output known and idle in reset and known after it, on the RTL in ``make test`` and on the synthesized netlist in Icarus in ``make gate``
==================  ===================================================================================

The top-level testbench contains:

- an AXI4 memory model with random latency, backpressure, reordering between IDs and error injection
- a register driver and a software ring manager
- a scoreboard of completion entries, output bytes and untouched guard bytes
- per-queue statistics predicted from the completion entries of the model
- protocol checkers on both ports and on the Q-channel
- a hook that stops the clock

Only the hardest units have a testbench of their own: the decoder engine and core, the Viterbi decoder, the LDPC decoder, the DMA, the queues and the power controller. The transmit and receive paths are tested at the top level.

Test demodulator
----------------

The decoding figures use BPSK over AWGN with noise deviation ``sigma = sqrt(1/(2 R Eb/N0))`` and ``R = 1/3``. Bit 0 is sent as +1. The received value ``y`` is turned into an LLR byte by

::

    LLR = sat(floor(4 * 2y / sigma^2 + 0.5), -32, 31)

The scale 4 was chosen with a quantized NumPy decoder at the floating-point threshold. Scales 4 to 6 give the same frame error rate within the statistics, 3 and below lose resolution, and 8 clips. The smallest of the equal scales keeps the most headroom below the saturation points of the decoder. No make target runs this sweep, and ``python3 dv/perf/float_turbo.py --seed 2024 sweep-scale --ebn0 1.0 --blocks 20000`` repeats it.

Figures
-------

================================  ==========================================================  =====================================================
figure                            how it is measured                                          command
================================  ==========================================================  =====================================================
floating-point 1 % point          NumPy max-log-MAP, exact recursions, extrinsic scaled by    ``make float``, which runs ``python3 dv/perf/float_turbo.py --seed 2024 threshold``
                                  0.75, K = 512, R = 1/3, eight iterations
half-iteration at K = 6,144       decoder core, eight fixed iterations, back-to-back blocks,  ``make test TB=turbo_dec TEST=throughput``, ``make test TB=turbo_dec TEST=throughput_logmap``
                                  in max-log mode and in log-MAP mode with the reset table
throughput with DMA               whole block, K = 6,144, E = 18,444, rv 0, eight fixed       ``make test TB=top TEST=fig_throughput``
                                  iterations, six blocks in one queue, memory latency 50 to
                                  100 cycles. The figure is the worst steady interval
                                  between completions.
fixed-point loss                  2,000 K = 512 blocks, A = 488 with a 24-bit TB CRC,         ``make test TB=top TEST=fig_fer``
                                  E = 1,548, rv 0, eight fixed iterations, at 1.25 dB (the
                                  floating-point 1 % point, taken as 1.0 dB, + 0.25 dB)
early termination                 2,000 blocks at 2.00 dB (the same point + 1 dB), CRC early  ``make test TB=top TEST=fig_et``
                                  termination, at most eight iterations. The figure is the
                                  mean of half-iterations / 2.
floating-point log-MAP 1 % point  NumPy log-MAP, exact max* in floating point, no extrinsic   ``make float``, which runs ``python3 dv/perf/float_turbo.py --seed 2024 --log-map threshold``
                                  scaling, K = 512, R = 1/3, eight iterations
log-MAP fixed-point loss          the blocks of the fixed-point loss figure in log-MAP mode   ``make test TB=top TEST=fig_fer_logmap``
                                  with the reset table, at the floating-point log-MAP 1 %
                                  point + 0.25 dB (1.168 dB)
log-MAP early termination         the early-termination figure in log-MAP mode, at the        ``make test TB=top TEST=fig_et_logmap``
                                  floating-point log-MAP 1 % point + 1 dB (1.918 dB)
gain of log-MAP mode              the same 2,000 blocks in both modes at the floating-point   ``make test TB=top TEST=fig_gain``
                                  max-log 1 % point (0.998 dB). The gain is reported and has
                                  no target.
busy, idle and energy per block   OpenSTA on the synthesized top, typical corner. The         ``make power``
                                  activity of every pin comes from 100,000-cycle windows of
                                  a zero-delay simulation of the netlist, running
                                  fig_throughput (max-log, and log-MAP with +logmap=1) and
                                  an idle queue. The enabled cycles of each clock gate are
                                  counted in the same simulation, and every gated net must
                                  carry two toggles per counted cycle in OpenSTA. The
                                  energy is busy power times the mean block interval of the
                                  same simulation.
energy per LDPC code block        OpenSTA on the synthesized ``kfec_ldpc_dec`` alone,         ``make power-ldpc TOP=kfec_ldpc_dec``
                                  typical corner. Its netlist is replayed cycle by cycle
                                  from a trace of its ports recorded from reset in the RTL
                                  simulation of ``tb_top``, with 40,000-cycle windows of
                                  back-to-back code blocks of the N = 2,304, rate-1/2,
                                  Z = 96 code at eight fixed iterations (``power_ldpc``, a
                                  mode of the power tests that ``make test`` does not run)
                                  and of an idle queue. A reduced decoder takes its trace
                                  from the ``back_to_back`` test of ``tb_ldpc`` at its own
                                  lanes.
                                  The replay fails on any output other than recorded, and
                                  the decoder's clock port is checked like a gated clock.
                                  The energy is busy power times the mean interval between
                                  decoded code blocks at the decoder's output.
loader time at K = 6,144          K = 6,144, E = 18,444, eight fixed iterations, alone in     ``make test TB=top TEST=loader_time``
                                  the block, memory latency 2 cycles without backpressure.
                                  The time runs from the first read of the LLR input to the
                                  response of the last HARQ write-back burst, taken at the
                                  AXI port, for new data at rv 0 and then a combine at rv 2
                                  on its buffer. The target is 24,000 cycles each.
LDPC throughput with DMA          whole block, the N = 2,304, rate-1/2, Z = 96 test code,     ``make test TB=top TEST=fig_ldpc_throughput``
                                  one code block per job, E = N, rv 0, eight fixed
                                  iterations, ten jobs of new data and then ten combines in
                                  one queue, memory latency 50 to 100 cycles. The figure is
                                  the worst steady interval between completions of either
                                  run, and the budget is 4,000 cycles.
LDPC fixed-point loss             2,000 code blocks of that code, A = 1,128 with a 24-bit TB  ``make test TB=top TEST=fig_ldpc_fer``
                                  CRC, E = 2,304, rv 0, eight fixed iterations, R = 1/2, at
                                  2.385 dB (the floating-point layered min-sum 1 % point of
                                  2.135 dB + 0.25 dB). The target is 1 %.
LDPC early termination            the same blocks at 3.135 dB (the point + 1 dB), CRC early   ``make test TB=top TEST=fig_ldpc_et``
                                  termination, at most eight iterations. The figure is the
                                  mean of the iterations reported in the completion entries,
                                  at most 3.0 and within 0.1 of the floating-point model's
                                  2.889 at that point. Every block is decoded again from the
                                  same LLR bytes in zero-syndrome mode, whose mean and frame
                                  errors are reported.
================================  ==========================================================  =====================================================

Every block of the channel figures is also compared bit for bit with the model, and a block that passes its CRC while differing from what was sent fails the test. The channel noise and the payloads come from their own seed, so the figures do not depend on simulation timing.

Log-MAP mode
------------

The engine testbench compares both modes with its step model, whose ``max*`` comes from the reference model. The turbo decoder testbench and the top level compare every block with the reference model in the mode and table of its job. A flat four-way compare in place of the grouped one, applied to a copy of the forward unit by ``dv/tb_siso/flat_compare.sh`` (a deliberate test bug), fails eleven tests of ``tb_siso``, ten of the twelve ``logmap_*`` tests and ``largest_spread``. In max-log mode and with a table of equal entries (``logmap_zero`` and ``logmap_seven``) it passes, because a flat compare is exact there. ``tb_siso/flat_bound`` computes the largest spread between candidates through different intermediate states over trellis paths from every start vector the design uses (381 in max-log mode, 388 in log-MAP mode), fails if it reaches 512, and drives a directed max-log segment that reaches 381. The log-MAP failures come from ``max*`` with unequal entries not being associative. No make target runs the script.

In max-log mode the engine checker asserts that the winner copies and corrections of every ``max*`` in the engine, which feed only the correction logic, stay at zero (``a_maxlog_held``). ``dv/tb_siso/maxlog_hold.sh`` (a deliberate test bug) removes that hold in a copy of the package, which leaves every decoded value unchanged. All eight max-log tests it runs (``small_k``, ``random_k``, ``random_k_gaps``, ``codes``, ``extreme``, ``clear``, ``spread`` and ``reset``) fail on the assertion. No make target runs the script.

=========================================  ===============================================================================
test                                       what it checks
=========================================  ===============================================================================
``tb_siso/logmap_*``                       reset, zero, all-seven, random and eight-distinct-entry tables, every shift, mixed modes per segment, gaps, extreme LLRs, clears and resets
``tb_siso/largest_spread``                 the largest compare spread a search finds in each mode (381 in max-log mode, 381 in log-MAP mode with a table whose last entry is 7 and ``S = 3``, 357 with the reset table)
``tb_siso/flat_bound``                     the largest cross-group compare spread over trellis paths from each start vector in both modes, below 512, and a directed max-log segment that reaches it
``tb_turbo_dec/logmap_all_k``              every K of the QPP table noiseless, with the reset, zero, all-seven and random tables and every shift
``tb_turbo_dec/logmap_noisy``              noisy blocks in log-MAP mode, decision by decision
``tb_turbo_dec/logmap_et``                 early termination by CRC and by unchanged decisions in both modes
``tb_turbo_dec/logmap_kill``               a kill in mid-decode of a log-MAP block, then further blocks
``tb_turbo_dec/logmap_mode_changes``       mode and table changes between consecutive blocks
``tb_turbo_dec/logmap_tail_case``          the widest tail vector of the design review with ``Lsa`` at its limit
``tb_ref/ref_logmap``                      the reset table's derivation, hand-worked ``max*`` and output trees, job flags
``tb_ref/ref_logmap_numpy``                the model against an independent NumPy decoder in both modes
``tb_ref/ref_metric_bound``                the exact compare bound from the tail vector, which fails at 512
``tb_top/logmap_back_to_back``             multi-block jobs of both modes alternating, each loaded while the one before it decodes
``tb_top/logmap_tables``                   a different table in each register, one of each shift
``tb_top/logmap_reg_reset``                reset values of the four registers, bits 31:26, partial strobes, reset after writes
``tb_top/logmap_tail``                     the widest tail vector with ``Lsa`` at its limit, in both modes
``tb_top/logmap_abort``, ``logmap_reset``  an abort or a reset while a log-MAP block iterates, then further jobs
``tb_top/logmap_table_write_sweep``        a table write swept cycle by cycle over a descriptor read, checked against the copy-cycle rule of the interface specification, then writes during busy descriptor reads
``tb_top/audit_logmap_flags``              reserved ``flags[7:6]`` on every opcode and ``flags[5:3]`` on the opcodes that ignore them, against the model with those bits clear
``tb_top/audit_logmap_flat``               tables of equal entries against the zero table on the same LLRs, in every early-termination mode, with filler and K = 40
``tb_top/audit_logmap_sq_head``            table writes once ``SQ_HEAD`` has passed a job's descriptor, and the table rotation that the interface specification gives software, under traffic
``tb_top/audit_logmap_port``               the reset table by its rounding rule, ``AW`` and ``W`` apart, a read with a write, and tables kept through Q-channel stops
=========================================  ===============================================================================

Loader and LLR buffer
---------------------

The loader (rate recovery and HARQ combining) and the LLR input buffer that it shares with both decoders have their own top-level tests. How the buffer is banked and how many values the loader moves per cycle are invisible in the decoded bits. Every job of these tests is therefore held bit for bit against the model, and the tests must pass on any design that meets the specification.

=======================  =====  ====================================================================================
test                     seed   what it checks
=======================  =====  ====================================================================================
``loader_cc_sizes``      1001   convolutional K = 16, 17, 18 and 511, each with E below K, below 3K, 3K - 1, 5 x 3K
                                and E_MAX, and K = 16 with random bytes 6 to 20 times past the buffer
``loader_stale_parity``  1002   K = 18, E = 18 over 32 columns (and other counts), which sends only d0, right behind
                                jobs that leave strong parity LLRs of the wrong sign in the buffer
``loader_cc_repeat``     1003   K = 16 with E from 3 to 10 times the 48 positions, over 1, 2, 7, 16, 31 and 32 columns
``loader_cols``          1004   1, 3, 31, 2, 32 and 18 columns, turbo and convolutional, E below and above the
                                circular buffer and never a multiple of the column count, and K = 6,144 at rate 1/3
                                over 1 and 31 columns
``loader_harq_chain``    1005   new data and then combine jobs on one HARQ buffer, one job at a time, with the
                                buffer held against the model after every job: every rv in turn, rv 3 with E
                                below K three times, E past the buffer, two and three code blocks with filler in
                                block 0, and K = 40 with filler and saturating sums
``loader_abort_harq``    1007   a queue abort while a HARQ write-back burst of its only job is outstanding, on new
                                data and on a combine, then new data and a combine on the same buffer
``loader_reset``         1008   reset on the LLR gather, in mid-job and on the hard-bit write of a short block, a
                                register read and write in the first cycle after it, then K = 18, E = 18
``loader_time``          1006   the loader time figure above
``loader_overlap``       1009   four K = 6,144 blocks at rate 1/3 and eight fixed iterations back to back in one
                                queue, with the last HARQ write-back response of every block after the first
                                before the first hard-bit write of the block ahead of it
=======================  =====  ====================================================================================

A test that can only fail if the decoded bits show the fault draws its inputs until the model shows that they do:

* ``loader_stale_parity`` uses weak systematic LLRs (magnitude 1 to 3) and keeps a block only when stale parity at step 8 alone, at step 17 alone and at both changes the Viterbi decisions of the model. Steps 8 and 17 are the last step of each half of a K = 18 block, the ones that a clear of K/4 offsets per bank would miss. Two earlier jobs, with the same stale parity at every step, fill both halves of the buffer whichever half the block is loaded into.
* ``loader_cc_repeat`` draws LLRs of both signs small enough that no sum saturates, and keeps a block only when leaving out any one of at least a quarter of its additions changes the decisions. A lost read-modify-write, a parity word written without its mask or a read that misses a pending write each leave out an addition.
* ``loader_abort_harq`` expects ABORTED from the aborted job, because its completion entry waits for the write response that is still outstanding, and expects no AXI transfer open once the queue is IDLE.

Other loader cases are covered by earlier tests:

- rv 3 with E below K by ``dec_rv3_short``
- filler in block 0 with C > 1 by ``dec_filler``
- a Q-channel request under a HARQ write-back by ``q_harq_burst`` and ``qchannel_harq``
- a reset during a HARQ write-back, an LLR gather and the iterations by ``dec_reset``

LDPC decode
-----------

The LDPC tests build every job as software would. A random TB gets its TB CRC, is segmented with ``K+ = kb Z``, filler in block 0 and a CB CRC24B per block when ``C > 1``, and each block is encoded by the model's systematic encoder. The codeword then goes through the circular-buffer walk from ``k0`` of the job's redundancy version and through the channel interleaver, and the channel LLRs are made from those bits, noiseless or through the channel model at the code's rate. The code table goes into memory at an 8-byte aligned address, now and then with its reserved bits set. The job model reads the table back from memory as the descriptor fetch does, so every job is held bit for bit against the model: output bytes, HARQ regions, completion entry and the guard bytes around both buffers. Where every codeword position but the filler is sent noiseless, the model must also return the sent payload before the job is submitted, and the design must return it too.

The environment allows descriptor-ID reads only within a submission ring or within the code table of a live LDPC job, up to the beat that holds its last entry.

========================  =====  ======================================================================================
test                      seed   what it checks
========================  =====  ======================================================================================
``ldpc_noiseless_*``      1301,  every committed test code at rv 0 to 3, E from N - F to 1.25 N, random filler and
                          1302   early-termination mode, even and odd tables, against the model and the sent payload.
                                 The test fails if the test-code folder holds a table that it does not list.
``ldpc_e_sizes``          1303   E from one bit to below N, where positions stay at zero, and from N to 4 N, where
                                 positions add again with saturation, with random magnitudes up to 127 and noise
``ldpc_filler``           1304   F up to 63 in code block 0, with one block and with two to four blocks
``ldpc_filler_combine``   1318   combines with F up to 63 in code block 0, one block and two to four, over HARQ
                                 regions of random bytes. Every job has filler bytes that saturate to a value
                                 other than +31, and the test fails if one has none. The write-back must hold
                                 +31 at those positions. It caught the deliberate test bug it was written for,
                                 the +31 forcing taken out of the LDPC gather of ``kfec_rr_harq`` in a copy of
                                 the tree, on ``a_ldpc_gather_words`` and, with that stop suppressed, on the
                                 output and HARQ bytes of every job.
``ldpc_multi_block``      1305   C of 2 to 16 with CRC24B per block, e0 and e1 on both sides of N, CRC early
                                 termination per block, noisy jobs with failing CB CRCs, and ``STAT_JOBS``,
                                 ``STAT_CBS`` and ``STAT_HALF_ITERS``, which must add the iterations of the entries
``ldpc_two_blocks``       1306   A = 2,000 with a 24-bit TB CRC on a rate-1/2 Z = 87 table of the families' shape,
                                 which must give C = 2 and F = 16
``ldpc_harq_chain``       1307   new data at rv 0, then combines at rv 2 and rv 1 on the same buffer, noisy, with
                                 write responses held back 100 to 600 cycles
``ldpc_bus_err_llr``      1308   two LDPC jobs in a row that fail on their LLR gather (HARQ gather in
``ldpc_bus_err_harq``     1309   ``ldpc_bus_err_harq``), then four LDPC jobs with other tables over two queues, which
                                 complete only if the failed jobs gave their table buffers back
``ldpc_abort``            1310   a queue abort while long LDPC jobs are in flight, then LDPC jobs on that queue
``ldpc_qchannel``         1311   a Q-channel request during an LLR gather, during the iterations and during a HARQ
                                 write-back of LDPC jobs, each denied within 8 cycles
``ldpc_reset``            1312   reset during an LLR gather, the iterations and a HARQ write-back, a register read
                                 and write in the first cycle after each, then LDPC jobs that decode
``ldpc_mixed``            1313   turbo, convolutional and LDPC decode at random over four queues, then each pair of
                                 LDPC with another decoder back to back in both orders in one queue
``ldpc_tables``           1314   three jobs with different tables back to back in one queue or over three, and a
                                 round where two jobs share one table
``ldpc_copies``           1315   rate 5/6, K = 1,920 in CRC mode with blocks that stop after two to seven
                                 iterations, while W and B of the output are held back
``ldpc_desc_errors``      1316   every LDPC descriptor check failing alone, thirteen kinds of table fault, and a bus
                                 error on a header or entry beat of a table, between valid LDPC jobs, then the
                                 statistics of both queues against the entries
``ldpc_crc_stop``         1317   a noiseless job of one and one of two code blocks for every committed test code in
                                 CRC mode, each block of which must stop after one iteration and report it
========================  =====  ======================================================================================

Two more tests aim at the code tables and the descriptor fetch:

==========================  =====  ======================================================================================
test                        seed   what it checks
==========================  =====  ======================================================================================
``ldpc_table_errors_*``     1331,  every check of a code table and of an LDPC descriptor failing alone (table limits,
                            1332   entries, segmentation against K = kb Z, decoding fields, and a table address off its
                                   8-byte alignment), over two queues, half of them followed by a valid job of another
                                   code. Each completes DESC_ERROR with its sw_tag and moves no data, with no HARQ access
                                   and no output byte written. Its table is read no further than the header and the
                                   entries that its count gives, a fault in the header is reported only after the header
                                   was read and a fault in the entries only after they were read, and a Q_ERROR interrupt
                                   is raised
``ldpc_table_bus_error_*``  1333,  in each of two rounds, a bus error on the header read of one table and on an entry
                            1334   read of the next (in both orders), in one queue, then a noiseless LDPC decode with a
                                   committed test code and its own table, which must complete OK and return the sent
                                   payload, and a turbo or convolutional job. The two failing jobs complete BUS_ERROR
                                   without HARQ access, and the error registers name the second one. Last, a table that
                                   fails its entry check, with a failing read of the descriptor behind it
==========================  =====  ======================================================================================

The job model adds LDPC decode jobs (``dv/ref/kfec_ref_job.svh``, ``dv/ref/kfec_ref_ldpc_job.svh``) to the bit-level LDPC classes: the table read and its checks, segmentation with ``K+ = kb Z``, rate recovery and HARQ per code block at ``harq_addr + r pad8(N)``, the layered decoder with the job's early-termination mode and the CRC it selects, and the decode output. The completion carries the sum of the iterations used in ``half_iters``.

The LDPC figures are merged from their shards by ``dv/merge_shards.py`` like the turbo ones. For ``fig_ldpc_et`` it takes the field that carries half-iterations for turbo as full iterations, and also fails when the mean lies more than 0.1 from the floating-point mean printed on the shard lines.

LDPC descriptor fetch
---------------------

``tb_dma`` reads LDPC descriptors and their code tables among turbo and convolutional ones, and plays the decoder's two table buffers. It grants a free buffer on three cycles in four and releases a used one 1 to 512 cycles after its job leaves the fetch. Each fetch result is held against the testbench's own descriptor and table check, and each job against its expansion. An LDPC job must leave with a buffer claimed for its tag that holds exactly the entries of its table, written in order. An entry written to a buffer without a claim, a second claim before the first is settled and a free of a buffer other than the claimed one each fail.

======================  =====  ======================================================================================
test                    seed   what it checks
======================  =====  ======================================================================================
``ldpc_random``         18     200 turbo and convolutional descriptors, half of them mutated, with 200 LDPC
                               descriptors among them, one in two with a change that may break the descriptor or its
                               table
``ldpc_errors_kill``    19     the same with bus errors on one descriptor in 16 and on a header or entry beat of one
                               valid table in 8, and random kills, which must complete BUS_ERROR or ABORTED
``ldpc_fast``           20     100 descriptors with 150 LDPC descriptors among them, with no backpressure on any AXI
                               channel or client and the dispatch always ready, so that table reads follow descriptor
                               reads back to back
``ldpc_reset``          21     100 descriptors with 100 LDPC descriptors, bus errors and kills, and two resets of 1
                               to 4 cycles in mid-traffic, each followed by new traffic that must run cleanly. The
                               testbench drops its claims at reset, so a claim, entry write or free carried over a
                               reset fails
======================  =====  ======================================================================================

LDPC decoder
------------

``tb_ldpc`` loads each block's channel values into the real LLR buffer through its loader port, position ``p = c Z + r`` in bank ``r mod 8`` at offset ``c ceil(Z/8) + (r >> 3)``. Lanes past ``Z`` in the last word of a column and the parity-2 field get random values, since the decoder must read neither. The testbench writes each job's table into a buffer it was granted, sends the job's blocks, and reads every output copy in natural order, sometimes from the word of the first bit after the filler. A copy is held for a random time and read again before its release, and it must not have changed. Every test compares each block's decisions, iteration count and CRC flag with the model, with random output backpressure and a cycle watchdog, and ends with the decoder idle and both table buffers and LLR halves free.

Channel values come from codewords of the encoder through BPSK, AWGN and the model's rate recovery at a random ``E``, ``k0``, column count and sometimes a combine, or are drawn at random, some at the limits and some zero. The committed test codes are read from ``dv/tests/cases/ldpc``. Random tables are drawn at every limit, either with a dual-diagonal parity part that encodes or as any valid table.

``test_codes`` also requires compared blocks in which the model clamps a Q value, an APP write and a scaled magnitude at their limits.

The testbench holds the table buffers as the fetch sees them. A grant of a buffer whose job may still send blocks fails, and so does a ready that stays low 16 cycles after the testbench has seen a buffer freed. The specification gives no such latency, so 16 cycles is the testbench's allowance.

========================  =====  ================================================================================
test                      seed   what it checks
========================  =====  ================================================================================
``test_codes``            1      every committed test code, in its own order and with its block rows and entries
                                 shuffled, at random LLRs and noisy codewords in every mode
``random_tables``         2      30 random tables at random Z, nb, mb and row weights (``random_tables_more``:
                                 60 more, seed 15)
``orders``                3      tables in which every layer reads a block column that the layer before it
                                 writes (the last layer counting as before the first), and tables with no such
                                 overlap
``et_modes``              4      early termination off, by TB and CB CRC and by zero syndrome, a stop at every
                                 count from 1 to 7, no stop, a CRC pass at the last iteration, CRC stops after
                                 iteration 1 where the check outlasts an iteration, and blocks whose checks all
                                 hold in an iteration that changed a sign
``max_iter``              5      max_iter 1 to 8 with early termination off, by CRC and by zero syndrome
``z_limits``              6      Z = 8 and Z = 96
``hold_crc``              7      K = 1,920 at rate 5/6 in CRC mode, stops after iterations 2 to 6, copies held
                                 up to 4,000 cycles, output ready low 60 % of the time
``tables_alternate``      8      two tables used alternately, three jobs with different tables back to back,
                                 and a job of 16 code blocks
``table_lifetime``        9      a buffer freed by the fetch's free, by a kill and by a retire of a job that sent
                                 no block, by its last block, and by a kill in mid-block while the buffer is
                                 granted again and rewritten, each reused with another table
``kill``                  10     a kill in mid-block and one at acceptance, with blocks behind each
``kill_sweep``            14     kills at random points of CRC-mode blocks with copies held, and a kill and a
                                 retire of a tag that holds no table while a block decodes
``crc_first``             16     CRC stops after iteration 1 on codes of four block rows, where the check
                                 outlasts an iteration, with the output's reads at random times
``crc_filler``            17     CRC-mode blocks with F of every residue mod 8 (0 to 63), each residue as one
                                 block with the TB CRC and as the first of two or three blocks with CB CRC24B,
                                 on four codes (K = 228 to 1,920), noiseless and noisy. For each residue and
                                 CRC, some first block must stop after iteration 1 and some after a later one
``reset``                 11     reset with a decoded block waiting and in mid-block, a table grant and LLR writes
                                 from the first cycle after reset, no ready or valid in reset
``throughput``            12     the decoder time figure below
``stall``                 13     output ready low 80 % of the time, read gaps, releases up to 3,000 cycles late,
                                 gaps between LLR and entry writes and between records
``crc_overlap``           18     CRC-mode blocks back to back on four codes whose iteration is shorter than the
                                 check of the copy before it (three tables of few circulants drawn in the test,
                                 Z = 96, 64 and 40, and ``r56_z96``), with the output's reads at random times
                                 and copies held up to 600 cycles. Every block must be handed out no sooner
                                 than its checks in series allow, at least 24 blocks must show the waits and at
                                 least 100 iteration boundaries must be held by a check. It fails on the
                                 deliberate test bug it was written for, the CRC wait taken out of
                                 ``run_drained`` of ``kfec_ldpc_ctrl`` in a copy of the tree, on
                                 ``a_crc_single``, and on the output half of the wait (``next_copy_free`` taken
                                 out) on ``a_write_not_held``.
``stall_mixed``           19     output ready low in bursts of up to 2,500 cycles, releases up to 2,000 cycles
                                 late, records back to back, short blocks, tables in which every layer overlaps
                                 the one before, four tables built to stall stage 2 of the layer pipeline while
                                 stage 1 holds an edge, and rate-5/6 CRC blocks whose check outlasts an
                                 iteration, with the counts below. It fails on the deliberate test bug it was
                                 written for, a stage 2 of ``kfec_ldpc_sched`` that loads during a stall in a
                                 copy of the tree, on ``a_s2_hold``.
``back_to_back``          20     noisy code blocks of a rate-1/2 table of 24 block columns (Z = 96, or ``+z``),
                                 eight iterations, back to back with no gaps and no backpressure, no two outputs
                                 further apart than the decoder's budget. It is the source of the busy trace of
                                 ``make power-ldpc`` for a decoder of reduced lanes
========================  =====  ================================================================================

The decoder's iteration boundaries and pipeline stages are not visible at its ports. These two tests check only the model and the ports, and count the cases they aim at with probes in ``tb_ldpc`` that read the decoder by hierarchical reference:

- a boundary held by a check is a run of cycles inside an iteration, from its start to the start of the check of its copy, in which the scheduler and the decision writes are idle and the CRC check is busy;
- a stage-2 stall is a run of cycles in which stages 1 and 2 of ``kfec_ldpc_sched`` both hold an edge and do not advance.

``crc_overlap`` first decodes two blocks of each code alone, early termination off, and takes the longest time per iteration from the release of the block's LLR half (the start of iteration 1) to its output valid, rounded up. Each code's iteration must be shorter than ``K/8`` cycles, the check of one copy at the eight bits per cycle of the architecture. The check of copy ``t`` starts when iteration ``t`` ends, and iteration ``t + 1`` cannot end before its verdict, so a CRC-mode block of ``T`` iterations is handed out no sooner than ``T`` checks of ``ceil(K/8) - floor(F/8)`` cycles each after iteration 1 began. Every CRC-mode block is held to that bound. A block shows the waits when ``T`` is 2 or more and the bound is later than ``T`` measured iterations and one check, which is when it could have come without them.

The three drawn codes are dual-diagonal tables with rows of at most eight circulants, every block column used: Z = 96 and 40 at mb = 4 (29 circulants each, ``K`` = 1,920 and 800) and Z = 64 at mb = 6 (39 circulants, ``K`` = 1,152). With the committed seed their iterations take 58, 57 and 79 cycles against checks of 240, 100 and 144, and ``r56_z96`` takes 109 against 240. Of 58 CRC-mode blocks, 33 show the waits, and 121 boundaries are held by a check (13,019 cycles). With the CRC wait taken out in a copy of the tree, the test fails on ``a_crc_single`` at cycle 12,207, in the first CRC-mode block. With that stop ignored (``+verilator+error+limit``) it also fails on the model at cycle 12,795, on a noiseless block that the model stops after iteration 1 and the copy ran to its limit of 8.

``stall_mixed`` aims at a stall of stage 2 while stage 1 holds an edge. Stage 2 holds the first edge of a layer until the layer before has handed its minima to the write-back, and that hand-over waits until the write-back of the layer before it has ended. The stall therefore follows a light layer that comes after a heavy one. Stage 1 holds an edge meanwhile only if the first two block columns of the next layer have no write to come from either layer, because such a read does not issue. Output backpressure does not reach the pipeline, since an iteration that has started never waits for the output. The four stage-2 tables alternate heavy and light block rows on nb = 24 over a dual-diagonal parity part: mb = 4 at Z = 8 with heavy rows of 19 circulants, and mb = 6, 8 and 8 at Z drawn from 8 to 32 with heavy rows of 16, 14 and 12. Light rows have 3 or 4. Each heavy row after the first begins with two columns that neither row before it has, then reads the two columns that the light row before it writes. The parity columns that a light row shares with the heavy row before it come early in that row, so their write-back does not hold the light row back. Every iteration then stalls stage 2 once at each heavy row after the first.

The decoder takes no code-block record while a decoded block waits for ``out_dec_ready_i`` (none in 11,941 such cycles of the committed seed), so output backpressure holds the whole decoder rather than letting a second block in. The test requires:

- at least 150 stage-2 stalls (218 in 1,584 cycles with the committed seed, all on the 16 blocks of the stage-2 tables);
- at least 5,000 cycles in which a record waits behind a decoded block;
- at least 30 blocks of two or more iterations that began while the output held a copy and saw it released only during their decode, 12 of them on tables in which every layer overlaps (the stage-2 tables among them), so that an iteration boundary waited for the release unless the first iteration outlasted it;
- at least 6 rate-5/6 ``K = 1,920`` CRC blocks of two or more iterations.

With stage 2 loading during a stall in a copy of the tree, the test fails on ``a_s2_hold`` at cycle 142, in its first block. With that stop ignored the scheduler loses count of its layer FIFO and the iteration never ends, so no block reaches the model. ``stall`` has no stage-2 stall with its seed and passes on that copy.

===============================  ==============================================================  =========================================
figure                           how it is measured                                              command
===============================  ==============================================================  =========================================
LDPC decoder time                N = 2,304, rate 1/2, Z = 96 (``r12_z96``), eight fixed          ``make test TB=ldpc TEST=throughput``
                                 iterations, from the code-block handshake to the output valid,
                                 channel copy included. The target is 2,400 cycles.
===============================  ==============================================================  =========================================

The model is tested in ``tb_ref``:

- ``ref_ldpc_codes``: every committed code and 200 random tables pass the table checks, the memory image and the text format read back unchanged, the encoder's words satisfy every check and a flipped bit fails one, and each rule of the table check refuses a table that breaks only it
- ``ref_ldpc_decode``: two decodes of a Z = 8 code worked by hand (signs, rounding, the 5-bit cap and the APP saturation), and noiseless blocks of every committed code and 60 random codes through rate recovery, which decode to the data in every mode
- ``ref_ldpc_rate``: the walk with wrap and filler, saturation of bytes and sums, combine, the HARQ layout and offsets, and the bank places for every Z
- ``ref_ldpc_numpy`` and ``ref_ldpc_numpy_seed20``: 300 random blocks each and 8 blocks whose checks hold in an iteration that changed a sign, against the NumPy fixed-point decoder of ``dv/perf/float_ldpc.py`` (decisions, count, CRC flag and APP), and the image of every committed code against the code generator's

Dropped jobs and coalescing at a full CQ
----------------------------------------

These tests hold two rules of the interface specification at the ports. An ABORTED entry, and a BUS_ERROR entry of a job whose descriptor was read, count in ``cb_count`` and ``half_iters`` only the code blocks finished before the job was dropped, and ``STAT_CBS`` and ``STAT_HALF_ITERS`` add those fields. When software takes entries only on ``irq_o``, with ``COAL_COUNT`` above the room of the CQ and no timer, only the entry that leaves the CQ full can set ``CQ_DONE``, and it must, or the jobs behind it wait for a slot for ever. Each test shows from the port trace that it met its case, and fails if the timing has moved it elsewhere.

=================================  =====  ===================================================================================
test                               seed   what it checks
=================================  =====  ===================================================================================
``abort_cb_count_gather``          1401   a K = 6,144 decode aborted 60 cycles after its descriptor read, with fewer LLR
                                          beats requested than the block needs: ABORTED, 0 blocks, 0 half-iterations
``bus_err_cb_count``               1402   a K = 1,024 decode whose first LLR burst gets SLVERR: BUS_ERROR, 0 and 0
``abort_cb_count_iterating``       1403   an abort after the LLR gather of K = 6,144 (8 iterations) and K = 1,024
                                          (4 iterations), before ``2 max_iter K/4`` cycles from the last LLR burst: 0 and 0
``tx_abort_cb_count``              1404   a sixteen-block encode aborted 40 cycles after its descriptor read, before the TB
                                          beats of block 0 have been requested: 0 blocks
``abort_cb_count_partial``         1405   eight decode blocks of K = 1,024, early termination off, aborted once the hard
                                          bits of block 0 are in memory and before the last block can end: 1 to 7 blocks,
                                          each with all ``2 max_iter`` half-iterations
``cc_dec_abort_cb_count_gather``   1406   a Viterbi decode of K = 400 to 512 with E near E_MAX, aborted soon after its
                                          first LLR burst, with fewer LLR beats requested than the block needs: 0 and 0
``cc_dec_abort_cb_count_written``  1407   a Viterbi decode with write responses held back, aborted once every data beat
                                          of its hard bits has been accepted and before the first response: ABORTED,
                                          1 block and 0 half-iterations, with the hard bits at the port equal to the model's
``ldpc_abort_cb_count_gather``     1408   a one-block LDPC decode of the Z = 96, rate-1/2 code with E near E_MAX, aborted
                                          in its LLR gather: 0 and 0
``ldpc_abort_cb_count_iterating``  1409   a one-block LDPC decode of the Z = 24, rate-1/2 code at eight fixed iterations,
                                          aborted within half the time that seven iterations take at the ports: 0 and 0
``ldpc_abort_cb_count_partial``    1410   8 to 16 LDPC blocks of the Z = 24 code, early termination off, aborted once the
                                          hard bits of block 0 are in memory: cb_count between the blocks written and the
                                          blocks gathered when the abort took effect, each with ``max_iter`` iterations
``cc_enc_abort_cb_count_unread``   1416   a convolutional encode aborted after its descriptor's last beat and before its
                                          first TB beat, with a read latency of 300 cycles: 0 blocks
``cc_enc_abort_cb_count_placed``   1417   a convolutional encode with write responses held back, aborted once all E coded
                                          bits have been accepted: ABORTED, 1 block, with the coded bits equal to the model's
``abort_cb_count_random_*``        1421   eight trials each of a turbo decode of C = 3 to 8 at fixed iterations, run whole
                                   to     for its length and then aborted at a cycle drawn uniformly over it: cb_count
                                   1423   between the blocks whose hard bits were answered OKAY and the blocks whose last
                                          LLR beat was accepted, ``2 max_iter`` half-iterations each, and the counters
                                          moved by exactly the entry's fields
``coalesce_cq_full_4``             1411   a CQ of four entries, ``COAL_COUNT`` 4, five K = 40 encodes with software taking
                                          entries only on ``irq_o``: one rise, after the third entry, then none
``coalesce_cq_full_2``             1412   a CQ of two entries, ``COAL_COUNT`` 2, five jobs: a rise after every entry
``coalesce_cq_full_random_*``      1413   CQs of two, four and eight entries on three queues, random ``COAL_COUNT`` above
                                   to     the room, short encodes and memory timing
                                   1415
=================================  =====  ===================================================================================

The lower bound of ``abort_cb_count_partial`` holds because block 0's hard bits are its output copy, which exists only once the decoder has finished it. The upper bound takes each block as decoded alone, two engines of at most two trellis steps per cycle, so no block ends earlier than ``2 max_iter K/4`` cycles after the one before it, and block 0 no earlier than that after its last LLR burst was requested. A cycle watchdog of 20,000 cycles without a new entry ends each coalescing run and names the registers of the queue. The run then reads the CQ by polling, so that the jobs still complete and are held against the model. The unit test ``tb_plat/cq_full_irq`` holds the same rule at the scheduler and the interrupt unit, including a set that stops a running timer and a ``CQ_HEAD`` write swept over the edge of the entry that fills the CQ.

A convolutional job has one code block by the descriptor checks, so the Viterbi and convolutional-encode tests have C = 1. Where the abort must come after a job's output has reached the port and before the job can complete, the memory model holds every write response back by 4,000 cycles, so the completion entry cannot have been started. No cycle count of an LDPC iteration is specified, so ``ldpc_abort_cb_count_iterating`` first runs the same block whole at one and at eight fixed iterations, with fixed memory timing. The difference of their spans from the last LLR beat to the first hard-bit address is seven iterations, the least time from the last LLR beat to the hand-over of the eight-iteration block. ``ldpc_abort_cb_count_partial`` reads with gaps in the read data, so that the gather sets the pace and the last blocks are still to come when block 0 is written. The bounds of ``abort_cb_count_random_*`` are port events of the same run. The upper bound holds while the drop comes sooner than ``2 max_iter K/4`` cycles after the abort's write response, the least time a block takes after its last LLR beat with two engines of at most two trellis steps per cycle (architecture notes). Each run must have at least one trial aborted with some but not all of its blocks written. A trial whose job completed before the abort is held against the model.

Cover points
------------

The cover points are the cases that must be seen in simulation:

- every K of the QPP table
- rv 0 to 3
- E below K, E equal to the buffer size and E above it
- filler in block 0
- C = 1 and C > 1 with both block sizes
- every early-termination mode and a stop in each
- K = 40 split across both engines
- a 16-bit tail-biting block
- every descriptor check failing alone
- a bus error on every AXI client
- an abort in every path stage
- a full CQ
- ring wrap on both rings
- coalescing by count and by timer
- a reset in mid-traffic
- a register access in the first cycle after reset

The Q-channel and statistics tests (``q_*`` and ``stats_*`` in ``dv/tb_top/tests.txt``) add these cover points:

- a request accepted with no queue enabled and with enabled empty queues
- a request denied for a job in flight, for a descriptor waiting for a CQ slot, for a running coalescing timer and for a HARQ write-back burst whose response is held back
- a doorbell whose handshake is swept over the cycles around the one in which the synchronized request is seen, at both phases of ``qreqn_i``, giving both a deny and a refusal until the exit
- the answer measured against its 8-cycle bound
- a register write with its address and data in different cycles, in either order, swept over the close of the register port on an idle and on a busy block
- a register access in the first cycle after an exit
- a register write, a read and a doorbell presented with the clock stopped, raising ``qactive_o``
- a reset in each of STOPPED, DENIED and REQUEST
- every completion status counted on all four queues, with turbo decodes of several code blocks
- a counter stepped past ``0xFFFFFFFF``
- a statistics write and clear during traffic, both with an exact and with an ambiguous order against a completion
- a failed completion write, whose entry and dropped jobs are not counted
- the reserved statistics offsets
- a statistics access in the first cycle after reset

``q_split_write`` numbers the edges from the first that samples ``qreqn_i`` low. It presents the first half of a register write at edges -1 to 7 and the other half one, two, three or five cycles later, on an idle block, which must accept, and with a K = 6,144 decode in flight, which must deny. A half that RUN would take by edge 3 must be taken at that edge, so a port that closes early fails. A write with a half taken by edge 3 must have its other half taken as in RUN and its response before the answer, which comes two edges after that response and no earlier than edge 5. A write with no half taken by edge 3 must wait for the exit or the deny and be taken in the first open cycle. Every write is read back after the round. The 8-cycle answer bound is applied only where the halves are one cycle apart, because a held half whose other half comes later delays the answer past it.

The statistics are checked exactly where the interface specification fixes every field of the entries counted. It leaves ``cb_count`` and ``half_iters`` open for an ABORTED entry and for a BUS_ERROR entry after the descriptor was read, so ``STAT_CBS`` and ``STAT_HALF_ITERS`` are then checked between the least and the most such entries can add.

Coverage
--------

``make coverage`` builds every testbench with Verilator line and user coverage (``COVERAGE=1`` in ``dv/run_tests.sh``) and runs every line of every ``tests.txt``, each test writing its own data file. The tests of ``tb_ref`` and the seven channel figures of ``tb_top`` are the exception. They run from the plain build, write no data, and are listed by the report. ``tb_ref`` holds no RTL. The figures reach no line, branch or cover point that the other tests miss. With and without the figures' files, the report on the data of the two-core CI run at commit c0ee6ca gave the same totals, the same unhit points and the same cover points hit. ``dv/coverage/report.py`` merges the files with ``verilator_coverage --write`` and takes the figures from the merged data. Only the RTL is counted, which is every file under ``rtl/`` except the bound ``*_checker.sv`` modules and the check enable they share (``kfec_check_enable.sv``). Testbenches, SRAM models and the reference model are left out. Counts are summed over every instance and parameter set of a module, so each figure belongs to a source location.

* A line is a source line that Verilator attaches to a coverage point. It is covered when every point that lists it was hit at least once.
* A branch is one arm of a decision as Verilator instruments it: the then arm and the else arm of every ``if``, an implied else included, every item of a ``case`` including ``default``, and both arms of every ``?:``. Verilator gives a ``case`` without ``default`` no point for the values that no item names, so those values are not counted.

The log-MAP tests add these cover points:

- each table register used by a job
- each index shift
- a mode change in both directions between consecutive code blocks, at the top level and in the decoder testbench
- a killed log-MAP block
- an early stop in each mode

The LDPC tests add these cover points:

- Z = 8, Z = 96 and three ranges between
- mb = 4 and mb = 12
- 96 circulants, and a block row of 20
- rv 0 to 3, new data and combine
- max_iter 1 and 8
- filler in code block 0, C = 1 and C > 1
- E below N and E above N
- every early-termination mode and a stop in CRC and in zero-syndrome mode
- every completion status

In ``tb_siso`` the step model also counts every table index in the forward and backward recursions and in each level of the output tree, over the segments whose table has unequal entries. Each log-MAP test fails if one of them was never taken.

The target is 90 % of the lines and 90 % of the branches of the whole RTL. The run fails when either figure is below its target, when a test fails or writes no data, when a line of the data cannot be parsed, or when a cover point is not hit. A test listed in ``dv/known_failures.txt`` may fail without failing the run, as in ``make test``, and its data is merged only if it wrote some. The report prints both figures, the figures of every RTL file, and the count of every cover point, and lists the unhit points in ``uncovered.txt`` beside the data. Instrumented simulation is slower, so the target gives each test 3,600 s of wall clock.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one range of lines per entry with the text of its first line and the reason. An entry whose first line no longer reads as quoted, or that matches no point, fails the run. We exclude only code that cannot run in simulation. That is the constant functions of the RAM wrappers that choose a macro shape, which run at elaboration, and the ``default`` arms of state ``case`` statements whose items name every value of the state enumeration.

Verilator places the counter of an ``if`` arm that ends in ``return`` after the return, so such an arm never counts. The RTL has four arms of this kind, which stay in the figures as unhit:

- the early return of ``reduce_once`` in ``kfec_qpp_agen``, taken for every K whose ``2 f2`` is below K;
- the two saturation arms of ``saturate`` in ``kfec_ldpc_cnu``, taken by the APP writes at their limits that ``tb_ldpc/test_codes`` requires;
- the wrap of ``circle_next`` in ``kfec_rr_ldpc_walk``, taken by every LDPC walk with E above N.

The cover points of the previous section are covergroups in ``dv/tb_top/kfec_tb_cover.sv``, instantiated in ``tb_top``. They observe the ports: descriptors on read ID 0, completion entries on write ID 3, error responses on every ID, the register port and the Q-channel. Where no port shows the case, they read the design by hierarchical reference. They read the busy flags of each path stage at an abort, the ring indices, the coalescing fires, the busy flags behind a Q-channel deny, and the choice of one or two picks in the walk. A job's cases are sampled when its completion entry is written. The monitor pairs each read-ID-0 burst with its address, and after an LDPC descriptor that passes its own checks it takes the bursts that continue the job's table from its address on, header first, as the descriptor fetch reads them. The LDPC points are then sampled from that table and the descriptor. A stop is fewer iterations than ``max_iter C`` in ``half_iters``, which counts full iterations for LDPC, and E is compared with N = nb Z for each code block. A table-read bus error completes with a zero ``sw_tag``, so ``ldpc_status.status.bus_error`` counts only bus errors of later transfers. The circular buffer of ``e_size`` holds 3K + 12 - 2F bits for a turbo block (F counts in block 0 only) and 3K bits for a convolutional one. The table names each point as the report prints it, with the tests that hit it.

================================================  ======================================================  ==========================================
cover point                                       case                                                    tests that hit it
================================================  ======================================================  ==========================================
``turbo_k.encode.k[0]`` to ``k[187]``             every K of the QPP table in table order, turbo encode   ``turbo_k_sweep``
``turbo_k.decode.k[0]`` to ``k[187]``             every K of the QPP table in table order, turbo decode   ``dec_k_sweep_even``, ``dec_k_sweep_odd``
``redundancy_version.encode.rv[0]`` to ``rv[3]``  rv 0 to 3, turbo encode                                 ``turbo_random_*``, ``turbo_k_sweep``
``redundancy_version.decode.rv[0]`` to ``rv[3]``  rv 0 to 3, turbo decode                                 ``dec_random_*``, ``cover_e_buffer``
``e_size.encode.below_k``                         E below K, encode                                       ``turbo_rv3_short``, ``abort_*``
``e_size.decode.below_k``                         E below K, decode                                       ``dec_rv3_short``, ``cc_dec_sweep``
``e_size.encode.equal_buffer``                    E equal to the circular buffer, encode                  ``cover_e_buffer``, ``cc_random_1``
``e_size.decode.equal_buffer``                    E equal to the circular buffer, decode                  ``cover_e_buffer``, ``cc_dec_sweep``
``e_size.encode.above_buffer``                    E above the circular buffer, encode                     ``turbo_e_large``, ``abort_*``
``e_size.decode.above_buffer``                    E above the circular buffer, decode                     ``dec_e_large``, ``cc_dec``
``filler_first_block.encode.seen``                filler in block 0, encode                               ``turbo_filler``, ``abort_*``
``filler_first_block.decode.seen``                filler in block 0, decode                               ``dec_filler``
``segmentation.encode.one_block``                 C = 1, encode                                           ``smoke``, ``turbo_k_sweep``
``segmentation.decode.one_block``                 C = 1, decode                                           ``turbo_dec``, ``dec_k_sweep_*``
``segmentation.encode.both_sizes``                C > 1 with blocks of K+ and of K-, encode               ``turbo_random_1``, ``turbo_filler``
``segmentation.decode.both_sizes``                C > 1 with blocks of K+ and of K-, decode               ``dec_multi_block``, ``dec_et_modes``
``early_termination.mode.off``                    early termination off                                   ``dec_et_modes``
``early_termination.mode.crc``                    early termination by CRC                                ``dec_et_modes``
``early_termination.mode.unchanged``              early termination by unchanged decisions                ``dec_et_modes``
``early_termination.stop.crc``                    a CRC stop before 2 max_iter C half-iterations          ``dec_et_modes``, ``cover_e_buffer``
``early_termination.stop.unchanged``              a stop on unchanged decisions before that               ``dec_et_modes``, ``turbo_dec``
``short_blocks.turbo_k40_decode.seen``            K = 40 turbo decode, split across both engines          ``dec_k40_1``, ``dec_k40_2``
``short_blocks.cc_k16_decode.seen``               a 16-bit tail-biting block, decode                      ``cc_dec_sweep``, ``cc_dec``
``short_blocks.cc_k16_encode.seen``               a 16-bit tail-biting block, encode                      ``cc_sweep``, ``cc_random_1``
``desc_check.failing.*``, 26 bins                 each descriptor check as the first one that fails       ``desc_errors_1``, ``desc_errors_2``
``bus_error.read_client.desc_fetch``              error response on read ID 0                             ``bus_err_fetch_1``, ``bus_err_fetch_2``
``bus_error.read_client.llr_gather``              error response on read ID 1                             ``dec_bus_err_llr``, ``cc_dec_bus_err_2``
``bus_error.read_client.harq_gather``             error response on read ID 2                             ``dec_bus_err_harq_read``
``bus_error.read_client.tb_gather``               error response on read ID 3                             ``bus_err_read_1``, ``bus_err_read_2``
``bus_error.write_client.harq_write_back``        error response on write ID 0                            ``dec_bus_err_harq_write``
``bus_error.write_client.hard_bits``              error response on write ID 1                            ``dec_bus_err_hard``, ``cc_dec_bus_err_1``
``bus_error.write_client.coded_bits``             error response on write ID 2                            ``bus_err_write_1``, ``bus_err_write_2``
``bus_error.write_client.completion``             error response on write ID 3                            ``bus_err_cqe``
``abort_stage.stage.desc_fetch``                  abort with the descriptor fetch busy                    ``abort_1``, ``abort_2``
``abort_stage.stage.loader``                      abort with the loader busy                              ``abort_harq``, ``cc_dec_abort``
``abort_stage.stage.turbo_dec``                   abort with the turbo decoder busy                       ``cover_abort_stages``
``abort_stage.stage.viterbi``                     abort with the Viterbi decoder busy                     ``cover_abort_stages``
``abort_stage.stage.rx_output``                   abort with the decode output busy                       ``cover_abort_stages``
``abort_stage.stage.tx_seg``                      abort during segmentation                               ``tx_abort_cc``, ``tx_abort_cc_2``
``abort_stage.stage.turbo_enc``                   abort with the turbo encoder busy                       ``cover_abort_stages``
``abort_stage.stage.cc_enc``                      abort with the convolutional encoder busy               ``tx_abort_cc``, ``tx_abort_cc_2``
``abort_stage.stage.rate_match``                  abort with the rate matcher busy                        ``abort_1``, ``abort_2``
``tx_kill.rises_in.launch_cycle``                 a kill rising in the transmit path's launch cycle       ``tx_kill_sweep``
``tx_kill.rises_in.start_cycle``                  a kill rising in the transmit path's start cycle        ``tx_kill_sweep``
``walk_picks.kind.two_in_row``                    two picks in one channel row                            ``cover_walk_pairs``
``walk_picks.kind.two_across_row``                two picks across a row end, odd column count            ``cover_walk_pairs``
``walk_picks.kind.two_one_column``                two picks with one column                               ``cover_walk_pairs``
``walk_picks.kind.split_row_end``                 a pair split at a row end, even column count            ``cover_walk_pairs``
``walk_picks.kind.one_null_partner``              one pick beside a NULL position                         ``cover_walk_pairs``
``walk_picks.kind.one_last``                      one pick as the last of E                               ``cover_walk_pairs``
``walk_picks.kind.one_single_part``               one pick in the systematic or convolutional part        ``cover_walk_pairs``
``queue_events.event_kind.cq_full``               a CQ with no free slot                                  ``cq_full``
``queue_events.event_kind.sq_wrap``               SQ_HEAD wraps to zero                                   ``ring_wrap_1``, ``ring_wrap_2``
``queue_events.event_kind.cq_wrap``               CQ_TAIL wraps to zero                                   ``ring_wrap_1``, ``ring_wrap_2``
``queue_events.event_kind.coalesce_count``        CQ_DONE set by the completion count                     ``coalesce_1``, ``coalesce_2``
``queue_events.event_kind.coalesce_timer``        CQ_DONE set by the timer                                ``coalesce_1``, ``coalesce_2``
``reset_events.event_kind.mid_traffic``           reset with AXI4 bursts outstanding                      ``reset_traffic_1``, ``dec_reset``
``reset_events.event_kind.first_cycle_access``    register access in the first cycle after reset          ``reset_traffic_1``, ``dec_reset``
``qchannel.event_kind.accept``                    QACCEPTn falls                                          ``q_accept_idle``
``qchannel.event_kind.deny_in_flight``            deny with a job in flight                               ``q_deny_1``, ``q_answer_bound``
``qchannel.event_kind.deny_pending``              deny with an undispatched descriptor                    ``q_deny_1``, ``q_deny_2``
``qchannel.event_kind.deny_timer``                deny with a coalescing timer running                    ``q_deny_1``, ``cover_qchannel_timer``
``qchannel.event_kind.exit_stop``                 QACCEPTn rises again after STOPPED                      ``q_accept_idle``
``qchannel.event_kind.wake_up``                   QACTIVE high with a register access waiting in STOPPED  ``q_wakeup``, ``q_doorbell_sweep``
``statistics.event_kind.clear_in_traffic``        STAT_CLEAR accepted with a job in flight                ``stats_clear_traffic_1``
``statistics.event_kind.saturation``              a counter update past 0xFFFFFFFF                        ``stats_saturate``
``ldpc_code.z.z_min``                             Z = 8                                                   ``ldpc_noiseless_*``, ``ldpc_crc_stop``
``ldpc_code.z.z_9_to_31`` to ``z_64_to_95``       Z of 9 to 31, 32 to 63 and 64 to 95                     ``ldpc_noiseless_*``, ``ldpc_crc_stop``
``ldpc_code.z.z_max``                             Z = 96                                                  ``ldpc_noiseless_*``, ``ldpc_abort``
``ldpc_code.mb.mb_min``                           mb = 4                                                  ``ldpc_noiseless_*``, ``ldpc_crc_stop``
``ldpc_code.mb.mb_max``                           mb = 12                                                 ``ldpc_noiseless_*``, ``ldpc_crc_stop``
``ldpc_code.circulants.limit``                    96 circulants                                           ``ldpc_noiseless_even``, ``ldpc_crc_stop``
``ldpc_code.row_weight.limit``                    a block row of 20 circulants                            ``ldpc_noiseless_odd``, ``ldpc_crc_stop``
``ldpc_job.rv.rv[0]`` to ``rv[3]``                rv 0 to 3, LDPC                                         ``ldpc_noiseless_*``
``ldpc_job.harq.new_data``                        new data, LDPC                                          ``ldpc_noiseless_*``
``ldpc_job.harq.combine``                         combine, LDPC                                           ``ldpc_harq_chain``
``ldpc_job.max_iter.one``                         max_iter 1, LDPC                                        ``ldpc_noiseless_*``, ``ldpc_e_sizes``
``ldpc_job.max_iter.eight``                       max_iter 8, LDPC                                        ``ldpc_noiseless_*``, ``ldpc_two_blocks``
``ldpc_job.filler.present``                       filler in code block 0, LDPC                            ``ldpc_filler``, ``ldpc_noiseless_*``
``ldpc_job.segmentation.one_block``               C = 1, LDPC                                             ``ldpc_noiseless_*``
``ldpc_job.segmentation.several_blocks``          C > 1, LDPC                                             ``ldpc_multi_block``, ``ldpc_two_blocks``
``ldpc_e_size.relation.below_n``                  E below N, LDPC                                         ``ldpc_e_sizes``, ``ldpc_harq_chain``
``ldpc_e_size.relation.above_n``                  E above N, LDPC                                         ``ldpc_e_sizes``, ``ldpc_noiseless_*``
``ldpc_early_termination.mode.off``               early termination off, LDPC                             ``ldpc_noiseless_*``
``ldpc_early_termination.mode.crc``               early termination by CRC, LDPC                          ``ldpc_crc_stop``, ``ldpc_noiseless_*``
``ldpc_early_termination.mode.syndrome``          early termination by zero syndrome                      ``ldpc_noiseless_*``, ``ldpc_e_sizes``
``ldpc_early_termination.stop.crc``               a CRC stop before max_iter C iterations                 ``ldpc_crc_stop``, ``ldpc_multi_block``
``ldpc_early_termination.stop.syndrome``          a zero-syndrome stop before that                        ``ldpc_noiseless_*``, ``ldpc_two_blocks``
``ldpc_status.status.ok``                         OK, LDPC                                                ``ldpc_noiseless_*``
``ldpc_status.status.crc_fail``                   CRC_FAIL, LDPC                                          ``ldpc_multi_block``, ``ldpc_harq_chain``
``ldpc_status.status.desc_error``                 DESC_ERROR, LDPC                                        ``ldpc_desc_errors``, ``ldpc_table_errors_*``
``ldpc_status.status.bus_error``                  BUS_ERROR of an LDPC job after its table                ``ldpc_bus_err_llr``, ``ldpc_bus_err_harq``
``ldpc_status.status.aborted``                    ABORTED, LDPC                                           ``ldpc_abort``
================================================  ======================================================  ==========================================

Formal properties
-----------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``, one folder per unit, ``JOBS`` tasks at a time, and prints one verdict per task. Each harness instantiates the unit at a small size and drives its inputs from free values, kept to legal handshakes by ``assume`` statements. Ghost counters and shadow registers in the harness turn "exactly once" and "in order" into one boolean expression per property, because the ``read_slang`` front end reads only immediate assertions and single-expression clocked assertions. Every property but the LDPC scheduler's progress bound also stands as a concurrent assertion in the unit's bound checker, so the simulation suite checks it as well. Simulation sees a stalled scheduler only through the cycle watchdogs of the tests.

A ``prove`` task is a full proof, by k-induction in smtbmc or by abc pdr. A ``bmc`` task is bounded. No counterexample exists up to its depth, and nothing is claimed beyond it. A task that fails, errors, times out or stays undecided fails the target. Each harness also has a ``cover`` task whose cover statements must all be reached, to show that the events the properties speak about happen under the assumptions.

=============================================================================  ================================  ==================  =============================  ========================================
property                                                                       unit                              engine              result                         mirrored by
=============================================================================  ================================  ==================  =============================  ========================================
a tag goes to a new job only after the old job's entry response or retirement  ``kfec_queue_sched``              abc bmc3            bounded, depth 40 (20 cycles)  ``a_tag_after_response``, ``a_tag_once``
each queue dispatches its SQ entries in order                                  ``kfec_queue_sched``              abc bmc3            bounded, depth 40 (20 cycles)  ``a_dispatch_sq_order``
a job ends (entry request or retirement) once, while it holds its tag          ``kfec_queue_sched``              abc bmc3            bounded, depth 40 (20 cycles)  ``a_end_held``
the jobs of one queue end in SQ order                                          ``kfec_queue_sched``              abc bmc3            bounded, depth 40 (20 cycles)  ``a_end_sq_order``
a completion entry carries its own job's SQ index                              ``kfec_queue_sched``              abc bmc3            bounded, depth 40 (20 cycles)  ``a_entry_index``
an entry flags a full CQ exactly when it leaves CQ_TAIL + 1 = CQ_HEAD          ``kfec_queue_sched``              abc bmc3            bounded, depth 40 (20 cycles)  ``a_entry_full``
at most eight bursts outstanding, read and write                               ``kfec_dma_rd``, ``kfec_dma_wr``  abc bmc3            bounded, depth 15              ``a_outstanding``
no burst crosses 4 KB or exceeds 16 beats, read and write                      ``kfec_dma_rd``, ``kfec_dma_wr``  abc bmc3            bounded, depth 15              ``a_ax_aligned_in_page``, ``a_ax_shape``
an error record names the ID and address of the burst that failed              ``kfec_dma_rd``, ``kfec_dma_wr``  abc bmc3            bounded, depth 12              ``a_error_record``, ``a_error_burst``
a read client gets one last beat per accepted request                          ``kfec_dma_rd``                   abc bmc3            bounded, depth 12              ``a_beat_has_request``
a write client gets one done per accepted request, with its tag                ``kfec_dma_wr``                   abc bmc3            bounded, depth 12              ``a_done_once``, ``a_done_tag``
QPP addresses at K = 40, 48 and 64 stay below K and form a permutation         ``kfec_qpp_agen``                 smtbmc k-induction  full proof                     ``a_range``, ``a_permutation``
pi(t + M) = pi(t) + M mod K, so the engines read opposite banks                ``kfec_qpp_agen``                 smtbmc k-induction  full proof                     ``a_bank_apart``, ``a_partner_offset``
no HARQ gather is requested while a write-back awaits its response             ``kfec_rate_recovery``            smtbmc k-induction  full proof                     ``a_gather_behind_responses``
QACCEPTn or QDENY answers within 8 cycles of the fall of ``qreqn_i``           ``kfec_power_ctrl``               abc pdr             full proof                     ``a_answer_bound``
QACCEPTn is never low with a job in flight or an AXI transfer open             ``kfec_power_ctrl``               abc pdr             full proof                     ``a_accept_no_job``
the register port stays closed while QACCEPTn is low                           ``kfec_power_ctrl``               abc pdr             full proof                     ``a_port_closed_when_stopped``
lane r < Z of the shifter takes lane (r + s) mod Z, for every Z, s and r       ``kfec_ldpc_shift``               smtbmc k-induction  full proof                     ``a_cyclic_shift``
no read of a block column meets an earlier read not yet written back           ``kfec_ldpc_sched``               abc bmc3            bounded, depth 30 and 22       ``a_read_after_write``, ``a_issue_not_pending``
reads follow the table and write-backs the reads, edge by edge                 ``kfec_ldpc_sched``               abc bmc3            bounded, depth 30 and 22       ``a_write_after_read``, ``a_reads_bounded``
an iteration ends with every circulant written back                            ``kfec_ldpc_sched``               abc bmc3            bounded, depth 30 and 22       ``a_every_edge_written``
a busy scheduler never goes more than 8 cycles without a read or a write       ``kfec_ldpc_sched``               abc bmc3            bounded, depth 30 and 22       none
=============================================================================  ================================  ==================  =============================  ========================================

Depths are in clock cycles, except for the queue scheduler. It gates its own clock, so its harness runs with ``multiclock on``, steps the clock as a signal and counts two steps per cycle. In its 20 cycles a job is dispatched, fetched, finished and completed, and a later job is retired behind a failed completion write, as its cover task shows. A tag is not yet reused within that depth. The formal tools take no derived clock, so in the DMA proofs the flop RAMs of the engines see each word gate as the write enable it stands for. This goes through a branch of the RAM wrappers that only the proofs compile. The gates themselves are tested in ``tb_wrappers`` and run in every simulation. The DMA depth of 15 cycles reaches eight bursts in flight with a cycle to spare for a ninth. The error and client rows run as a separate task at 12 cycles, by which the first error record and the first done have been seen. The LDPC layer proof runs at nb = 4 with four circulants to depth 30, and with six circulants to depth 22, once at nb = 4 with an 8-entry layer FIFO and once at nb = 5 with block rows of three circulants in a 3-entry FIFO, which they fill. The shifter harness has no state, but its clocked check is first sampled at the first clock edge, so its tasks run to depth 2, where the base case checks it. The QPP and loader proofs carry helper assertions (the closed form of the QPP recursion, the loader's own write-back count) that make the properties inductive, and they are checked like the others.

Each harness constrains its unit as follows:

- The queue scheduler sees rings of two or four entries, ring registers written only in IDLE, fetch results in dispatch order and one path result per fetched job. DMA errors, busy flags and completion-write responses come only for tags and writes in flight, and reset is free at any cycle.
- The DMA engines get requests of 1 to 160 bytes below 16 KB, held until taken. The subordinate answers only accepted bursts, with ``rlast`` on the last read beat (IDs may interleave) and a write response after the last data beat of the burst.
- The loader gets turbo decode jobs with K = 40 and up to two code blocks, read data that matches each request, at most two write-back requests held by the DMA, and a write-back done at any time after its request. The LLR gather and the walk are cut out of the model and their done and ready flags left free, which only adds behaviour. The cover task alone also keeps the DMA ready and free of errors, to keep its traces short.
- The QPP generator takes K, f1 and f2 from one row of the interleaver table (E-UTRA Multiplexing and channel coding, Table 5.1.3-3), with start and advance free.
- The power controller sees a requester that keeps the Q-channel protocol, a register port that drains within 3 cycles of closing, and new work only from a register transfer, taking effect at the latest in the cycle after the port is idle.
- The LDPC shifter takes free data, Z, shift and lane, with 1 <= Z <= the lane count, shift < Z and lane < Z, at 96 lanes of 1 and of 8 bits and at 12 lanes of 2 bits. Its cover task reaches, at 96 lanes, a lane whose source wraps with Z below 96 and with Z = 96, and a nonzero shift that does not wrap.
- The LDPC layer scheduler runs at Z = 8 on a code table that the solver picks and that holds still: one to four entries (one to six in the larger tasks), block columns below nb, shifts below Z, a last entry that ends a block row, and no block row with a column twice or more circulants than its weight limit (4 or 3), as the descriptor check ensures. The table RAM answers one cycle after a read. Reset is held in the first cycle only, start and flush are free, a start is taken only while the scheduler is idle and no flush is asserted, and the rotation clear is tied low. The cover task reaches one and two whole iterations, a stall on a pending block column, a full layer FIFO and a layer waiting for the hand-over.

We checked that each proof can fail by planting deliberate test bugs in a copy of the design. ``dv/formal/planted_bugs.sh`` changes one line of the RTL by ``sed`` in a copy of the tree under ``build/planted_bugs/``, checks that the change took, runs one proof task on the copy, and reports the bug as caught when the task finds a counterexample or fails its induction step. It exits 0 only when every bug is caught and 2 when a change does not apply. The tree itself is never changed, and no make target runs the script. In its last run every bug was caught:

==============================================================================  ========================  ==========================  =====================================
deliberate test bug                                                             task                      fails                       how
==============================================================================  ========================  ==========================  =====================================
queue scheduler: a tag freed when its entry is issued, not at the response      ``queue_sched/bmc``       ``a_end_held``              trace from reset, step 27 of 40
DMA read engine: a burst not cut at its 16-beat boundary                        ``dma_rd/bursts``         ``a_in_page``               trace from reset, step 5
DMA write engine: the done taking the tag of entry 0                            ``dma_wr/routes``         ``a_done_route``            trace from reset, step 8
QPP generator: ``pi`` not reduced by K                                          ``qpp_agen/k40``          ``a_run_recursion``         induction step, base case holds
QPP generator: ``2 f2`` replaced by ``f2``                                      ``qpp_agen/k40``          ``a_setup_state``           trace from reset, step 2
loader: the HARQ unit told that no write-back is open                           ``rate_recovery/prove``   ``a_harq_order``            induction step, base case holds
power controller: a decision that ignores the work of the previous cycle        ``power_ctrl/prove``      ``a_accept_no_job``         trace from reset, step 7
LDPC shifter: the wrap point one lane short whenever Z is below 96              ``ldpc_shift/lanes96``    ``a_cyclic_shift``          trace from reset, step 1
LDPC layer scheduler: no stall on a block column that is still to be written    ``ldpc_layer/nb4_c6``     ``a_no_stale_read``,        trace from reset, step 5
                                                                                                          ``a_pending_shadow``
==============================================================================  ========================  ==========================  =====================================

The two QPP bugs are caught by the helper assertions, not by ``a_range`` and ``a_permutation``, and the unreduced ``pi`` and the loader bug are seen only by the induction step, with no trace from reset within the depth of 3. These proofs no longer pass with the bug in place, but no planted bug has been shown to break ``a_range`` or ``a_permutation`` themselves.
