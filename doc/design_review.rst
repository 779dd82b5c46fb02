Design review
=============

The plan was reviewed before design work, by reviewers who had no part in it and had only the requirements and the plan. They worked concrete cases through it and reported faults they could show. Each row gives the failing case, its severity, what changed, and the test or run that covers it. A test is named ``testbench/test`` as in the ``tests.txt`` files, and ``tb_<name>/<test>`` is run by ``make test TB=<name> TEST=<test>``. A test counts here only where it has been run and passes, or where the known-issues list says otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - The descriptor check bounds only the totals. C = 2, K+ = 40, A = 8, L_tb = 0 and F = 24 add up, but block 0 must hold 24 filler and 24 CRC bits in 40. The payload count then underflows, and block 1 writes 8 bits before the output buffer.
     - high
     - The check also requires A >= 1, C- <= C, C > 1 only when A + L_tb > 6,144, and a first block larger than F + L_cb.
     - ``tb_dma/desc_directed``, ``tb_ref/ref_validation``, ``tb_top/desc_errors_1``, ``tb_top/desc_errors_2``
   * - The ring registers can be rewritten while aborted jobs still owe completions. When the CQ moves to a 16-entry ring, three late completions land 3 KB past it.
     - high
     - Each queue has the states IDLE, ENABLED, DRAINING and ERROR. The ring registers change only in IDLE and otherwise answer SLVERR.
     - ``tb_plat/ring_rewrite``, ``tb_top/ring_rewrite_draining``
   * - A HARQ read overtakes the write-back of the job before it. When a new-data job and a combine on one HARQ buffer run back to back, the combine reads stale data.
     - high
     - A HARQ gather waits until every earlier HARQ write-back has its write response.
     - ``tb_top/harq_chain``, ``tb_top/harq_triple``, assertion in ``kfec_rate_recovery_checker``
   * - The Q-channel accept races a register write. A doorbell in the cycle in which the request is seen leaves work pending after the accept.
     - medium
     - The register port closes first, and the transfers it has accepted finish before the decision. Work seen in either of the two cycles before the answer denies the request.
     - ``tb_top/q_doorbell_sweep`` (the doorbell swept over the cycles around the one in which the request is seen), ``tb_top/q_answer_bound``, ``tb_power/*``, the ``power_ctrl`` proof of ``make formal``
   * - CRC early termination with a zero-length or short CRC passes wrong blocks. With an 8-bit CRC checked about three times per block, about 1.2 % of blocks (3 x 2^-8) would pass falsely.
     - high
     - CRC early termination is accepted only with a 24-bit CRC, and any other CRC ends the job with DESC_ERROR.
     - ``tb_dma/desc_directed``, ``tb_ref/ref_validation``, ``tb_top/desc_errors_1``, ``tb_top/desc_errors_2``
   * - Convolutional K is restricted to multiples of 8, so a 43-bit block is refused.
     - medium
     - Any K from 16 to 512 is accepted. The buffer is banked at ceil(K/2), and the TB gather and CRC take a partial last byte.
     - ``tb_ref/ref_validation``, ``tb_dma/desc_directed``, ``tb_viterbi/noiseless_all_k``, ``tb_top/cc_sweep``
   * - The interleaved half-iteration has no write address. In window 5 the forward unit reads pi(163) while the backward unit writes j = 156.
     - low
     - The address pi(j) and the bank-swap bit travel through the window LIFO.
     - ``tb_turbo_dec/window5``
   * - Early termination by unchanged decisions could never stop before iteration 3.
     - medium
     - The decoder stops at the end of any iteration i >= 2 whose second-half decisions equal those of iteration i - 1. The 2.5-iteration target is measured with CRC termination.
     - ``tb_turbo_dec/et_modes``
   * - The loader and AXI budgets left out the clear, the HARQ gather and the combine case.
     - low
     - The budget was corrected. In release 1.0 (commit 30adf2c) the input buffer had one loader write port, and the loader took about 43,100 cycles per K = 6,144 block. No test of that release timed the loader, so no make target gives this figure. It fitted inside the decode of 49,890 cycles per block, measured at that commit by ``make test TB=turbo_dec TEST=throughput``. The loader now moves two values per cycle.
     - ``tb_turbo_dec/throughput``, ``tb_top/fig_throughput`` (25,093 cycles per block with DMA in the longest interval), ``tb_top/loader_time`` (17,752 cycles for new data and 20,074 for a combine with the loader of the radix-4 decoder)
   * - A tag that goes to a new job while the completion entry of its old job is still being written would carry a failure of that write to the wrong job. The review checked when the plan frees a tag.
     - none
     - No change. The plan frees an in-flight tag only after the write response of its completion entry, or when the job is retired without one, so two jobs never share a tag.
     - the ``queue_sched`` proof of ``make formal`` (``a_tag_after_response`` and ``a_tag_once``, also asserted by ``kfec_queue_sched_checker`` in every simulation of the scheduler), ``tb_plat/cqe_error``, ``tb_top/bus_err_cqe``, and ``dv/formal/planted_bugs.sh``, in which a tag freed when its entry is issued fails ``a_end_held``
   * - A queue stopped in ERROR by a failed completion write still has later jobs in flight, whose entries it can no longer write. A job that waited for its entry would hold its tag for good.
     - none
     - No change. The plan retires those jobs without a CQ entry, frees their tags and counts them in the ``DROPPED`` field of the queue's ``STATUS``.
     - ``tb_plat/cqe_error`` (three jobs dropped in ERROR and two more after a failure while DRAINING, none with an entry), ``tb_top/bus_err_cqe``, the ``queue_sched`` proof, whose cover task retires a later job behind a failed completion write

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - K = 512, rv 3 and E = 300 collect only parity, so every L_app is 0 and the decisions are all zero. The CRC of an all-zero block with a zero start is zero, so the job completes OK with a zero payload.
     - high
     - Every CRC register starts at all ones, in the encoder and the decoder, and filler never enters a CRC. An all-zero block then always fails.
     - ``tb_ref/ref_known_answers`` (all-zero blocks fail), ``tb_top/dec_zero_llr`` (all-zero LLRs complete CRC_FAIL, turbo and convolutional)
   * - With rv 0 the walk starts at 2R and leaves out 2R systematic bits, so noiseless decoding at E = K + 4 fails.
     - high
     - The walk starts at k0 = 24 R rv, so rv 0 sends the whole systematic stream first.
     - ``tb_ref/ref_rate_match`` (rv 0 with E = K + 4 selects exactly d0), ``tb_top/dec_k_sweep_even`` and ``tb_top/dec_k_sweep_odd`` (every K decodes noiselessly at rv 0 with E from K + 4)
   * - The ring pointers, the phase and the undispatched descriptors are undefined after an abort and a ring change.
     - medium
     - Undispatched descriptors stay queued through an abort and run after the next enable. A ring write in IDLE clears the indices of both rings and sets the phase to 1.
     - ``tb_plat/ring_rewrite``, ``tb_plat/abort``, ``tb_top/ring_rewrite_draining``
   * - QACTIVE cannot wake the block once the system has stopped its clock.
     - medium
     - ``qactive_o`` takes the register port's valids with no clock in between, and the access completes once the clock runs again and the channel has left STOPPED.
     - ``tb_top/q_wakeup`` stops ``clk_i`` after an accept, presents a write, a read and a doorbell, and checks ``qactive_o`` and the completed accesses after the restart

Radix-4 decoder
---------------

The plan for the radix-4 engines, the four-way banks and the faster loader was reviewed before design work by one reviewer who had no part in it. The review worked through ordinary operation, limits and mode changes, and the budgets. The bank claims were checked over every entry of the QPP table, and the grouped four-way compare against unbounded radix-2 arithmetic on random runs. The staging banks were checked for every column count, and the walk at K = 6,144 for every redundancy version. No high-severity fault was found.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Clearing a half in K/4 cycles misses the last offset of a convolutional K that is not a multiple of 4. K = 18 (M = 9) uses offsets 0 to 4 of each bank, but four cycles clear only 0 to 3. With E = 18 over 32 columns the walk touches only d0, so the decoder reads Lp1 and Lp2 at k = 8 and 17 from an earlier job.
     - medium
     - The clear writes ``ceil(M/2)`` offsets of every bank, and the banks hold a quarter of the larger of the turbo and the convolutional maximum K.
     - ``tb_top/loader_stale_parity`` (K = 18, E = 18 behind jobs that leave strong wrong-sign parity, with inputs chosen so that a stale value at step 8 or 17 changes the decoded bits), ``tb_top/loader_reset``, the clear check of ``kfec_rr_harq_checker``
   * - The plan overstated the read-modify-write distance as 132 positions. At two positions per cycle a position comes back after 48 positions (convolutional K = 16, 24 cycles), and a parity word after 8 cycles.
     - low
     - The read-modify-write takes two cycles from read to write, and parity words are written with lane masks. ``kfec_rr_walk_checker`` asserts that no read meets a word with a write pending.
     - ``tb_top/loader_cc_repeat`` (K = 16 with E 3 to 10 times the 48 positions, inputs chosen so that one lost addition changes the decode), ``tb_top/loader_cc_sizes``, ``tb_top/cover_walk_pairs``
   * - The loader figure of the plan, the 43,100 cycles of release 1.0, contradicted its budget table of 30,100 cycles.
     - low
     - Both are stated, as built and as planned, and the new loader is measured against its own budget of 24,000 cycles.
     - ``tb_top/loader_time``

Energy per block and log-MAP mode
---------------------------------

The plan for the energy work on the radix-4 decoder and for the log-MAP correction table was reviewed before design work by one reviewer who had no part in it. The review worked both plans through ordinary operation, limits and mode changes, and the budgets. It also checked:

- the log-MAP width bound, by exact arithmetic and by a search over LLRs and tables
- the radix-4 grouping under ``max*`` at both levels
- mixed-mode jobs with the loader one block ahead
- per-word clock gating with write masks, and the LIFO's read and write of one word in a cycle
- the energy arithmetic

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - With the hard-decision copies in one RAM per parity, the CRC check and the decode output share one read port. Job 1 (K = 6,144, early termination off, one iteration) is still being read out under write back-pressure when job 2 (K = 40, CRC early termination) finishes half-iteration 1. The CRC check of job 2 then reads the other copy of the same RAM.
     - high
     - The output reads first and the CRC check waits, as before. The copies sit in separate address ranges. ``kfec_turbo_mem_checker`` asserts one reader per cycle, in-order streams, and no read of the copy being written.
     - ``tb_turbo_dec/hd_port_share``, ``tb_top/dec_hd_port_share`` (both jobs checked bit for bit against the reference model)
   * - Software cannot control one global table bound at descriptor read. A queued log-MAP job that is not yet dispatched is read after software rewrites the table for another job, and it silently decodes with the wrong table.
     - medium
     - Four table registers, ``LOGMAP0`` to ``LOGMAP3``, are selected by ``flags[5:4]``. The table is copied in the cycle in which the descriptor's first beat is accepted, and the interface specification states which writes that copy sees.
     - ``tb_top/logmap_table_write_sweep`` (a table write swept cycle by cycle over a descriptor read), ``tb_top/logmap_tables``, ``tb_dma`` (tables rewritten at random under traffic), the copy assertion of ``kfec_desc_fetch_checker``
   * - Gated-clock activity was taken from the toggle rate of the enable. The decoder's enable stays high for a whole block while its gate passes every edge, yet its clock net read about 3 % of the clock rate with the earlier method of ``make power`` (last at commit 5ef5242).
     - medium
     - Every clock-gate output is annotated with two toggles per cycle in which its latched enable is high, counted in the same simulation, and is given the ideal clock's slew. ``make power`` fails when any gated net or one of its clock pins is used at another rate. The low reading came not from the enable's rate but from OpenSTA's cap of one toggle per slew on the unbuffered gate output (306 ns slew on 25,695 clock pins), which the slew setting removes.
     - ``make power`` (the gated-net check passes on every gate in the busy and idle runs, and a halved count, a missing gate and the old slew, each applied to a copy as a deliberate test bug, make it fail)
   * - The metric-width bound leaves out the tail vector as a start vector, in both modes. The code 1 tail pairs (-32, -32), (31, -32) and (-32, -32) give beta[K] a spread of 160, and the argument then allows 160 + 3G, which is above 512.
     - low
     - The exact largest compared distance in the first three steps from the tail vector is computed in both modes by branch and bound over every tail LLR and branch input. It is 318 in max-log mode and at most 318 in log-MAP mode with any table, so the tail vector needs no saturation and max-log mode is unchanged.
     - ``tb_ref/ref_metric_bound`` (runs ``dv/perf/metric_bound.py``, which fails at 512), ``tb_turbo_dec/logmap_tail_case``, ``tb_top/logmap_tail`` (these tail LLRs with Lsa at its limit, both modes)

Engine closure and LDPC decoder
-------------------------------

The plan for closing the radix-4 engine (energy and layout) and for the QC-LDPC decoder was reviewed before design work by one reviewer who had no part in it. The review worked both plans through ordinary operation, limits, errors and mode changes, and the budgets. It also checked:

- the variable-Z shifter (a down-shift by s, an up-shift by Z - s and a select on r < Z - s) exhaustively for every Z from 8 to 96 and every shift
- a layered schedule with stalls, which gave 926 to 1,845 cycles for eight iterations of a rate-1/2 Z = 96 code, and at most 2,133 with the channel copy
- the loader at the budget code, about 2,800 cycles for new data and 3,970 for combine
- a floating-point layered normalized min-sum decoder on a code of the same shape
- the energy arithmetic

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A table buffer leaks when a job's last code block never reaches the decoder. The first LLR gather of an LDPC job returns DECERR and the job completes BUS_ERROR, a second job does the same, and the next LDPC descriptor waits in the fetch for a buffer forever, with every queue behind it.
     - high
     - Each table buffer carries its job's tag. It is freed when the job's last code block has decoded, when the tag is killed (abort or bus error), when the tag's completion is written, or by reset, whichever comes first. A table that fails its check, or whose read fails, frees its buffer in the same cycle. ``kfec_ldpc_dec_checker`` and ``kfec_desc_fetch_checker`` assert the ownership rules.
     - ``tb_top/ldpc_bus_err_llr``, ``tb_top/ldpc_bus_err_harq`` (two failing jobs in a row, then LDPC jobs that need both buffers), ``tb_top/ldpc_table_bus_error_1``, ``tb_top/ldpc_table_errors_1``, ``tb_top/ldpc_abort``, ``tb_top/ldpc_reset``, ``tb_ldpc/table_lifetime``, ``tb_ldpc/kill_sweep``, ``tb_dma/ldpc_errors_kill``
   * - The CRC check can read a decision copy that the decoder is overwriting. At rate 5/6 and K = 1,920 in CRC mode the check of iteration 2's copy runs 240 cycles, iteration 4 starts writing the same copy about 124 cycles in, so the verdict mixes two iterations and a pass releases a copy other than the one checked.
     - high
     - The decoder waits at an iteration boundary until the CRC check and the output unit have both finished with the copy it is about to write. The decoder checker asserts that a held copy is never written.
     - ``tb_top/ldpc_copies`` (rate 5/6, K = 1,920, CRC mode, hard-bit writes held back), ``tb_ldpc/hold_crc``, ``tb_ldpc/crc_first``, ``tb_ldpc/crc_overlap``, whose codes iterate faster than the check and which fails when the CRC wait is taken out in a copy of the tree (a deliberate test bug)
   * - The early-termination target of 2.5 iterations is out of reach even in floating point. A floating-point layered min-sum decoder on a rate-1/2 Z = 96 code of the families' shape reaches 1 % FER at about 2.17 dB and needs 2.95 mean iterations with a CRC stop at 3.17 dB, with no block done in one iteration.
     - medium
     - The LDPC target is at most 3.0 mean iterations and within 0.1 of the floating-point model's mean at the same point, both reported.
     - ``tb_top/fig_ldpc_et``, ``make float`` (floating-point mean with a CRC stop at the same point)
   * - The turbo rule "C > 1 only when A + L_tb > 6,144" refuses LDPC transport blocks of more than one code block. A = 2,000 with a 24-bit TB CRC needs C = 2 with a Z = 87 rate-1/2 table and fails the descriptor check.
     - medium
     - For opcode 4 the rule is C > 1 only when A + L_tb > kb Z.
     - ``tb_top/ldpc_two_blocks`` (A = 2,000 on a rate-1/2 Z = 87 table gives C = 2), ``tb_top/ldpc_table_errors_1`` (C = 2 refused when A + L_tb <= kb Z)
   * - Removing the log-MAP cost alone cannot meet the energy budget. Release 1.0's 84.2 uJ over 25,043 cycles allows 215 mW, everything outside the engines draws about 60 mW, so the engines may draw about 155 mW, below the 165.8 mW of the engines before the log-MAP mode. These figures are by the earlier power method. By the current method release 1.0 takes 74.24 uJ.
     - medium
     - The engine limit is the budget power minus everything outside the engines, recomputed after the power method was rebuilt on the netlist's own activity, and each engine sub-unit is reworked with its own limit per trellis step.
     - ``make power`` by the rebuilt method on the netlists of commit 5f66847 and of commit 31bd2b6, which has the reworked engines: the engine limit is 130.57 mW for both engines against 51.67 mW drawn in max-log mode, and the energy per block 43.40 uJ against 74.24 uJ for release 1.0. The forward, backward and output parts stay above their radix-2 limits per step after both attempts (known issues)
   * - A combine at the budget code (N = 2,304, rate 1/2, Z = 96) comes within about 1 % of the 4,000-cycle budget per code block unless the LLR gather overlaps the HARQ gather, by the review's loader estimate of 3,970 cycles.
     - none
     - No change. The budget stands, and both kinds of job are measured against it.
     - ``tb_top/fig_ldpc_throughput`` (new data 2,677 and combine 3,739 cycles per code block in the longest interval)

Lower-ranked findings, each now in the design:

- The 10.4 ns loop guide grown by half is the whole period, so it is a guide for synthesis and the routed layout is the judge. ``make synth TOP=kfec_siso LISTS=kfec_turbo_dec`` reports each recursion loop by name. At commit 1227fc5 the loops took 9.67 and 9.60 ns, and two layout attempts of the whole engine on that RTL left them at -0.019 and -0.321 ns of setup slack after global routing. The engine is now laid out as four units, and all four close (``make pnr``, commit bd76cd8). After synthesis of each unit alone the alpha loop takes 9.32 ns and the beta loop 8.96 ns (``make synth`` of ``kfec_siso_fwd`` and ``kfec_siso_bwd``, commit 090af5b). In the synthesized top they take 10.65 and 10.77 ns (``make synth TOP=kfec_top LISTS=kfec_top``, commit c0ee6ca), over the guide, which the known issues list.
- A block row is limited to 20 circulants, the size of the layer FIFO. The table check refuses a longer row (``tb_top/ldpc_table_errors_1``, ``tb_dma/ldpc_random``), and ``kfec_ldpc_sched_checker`` asserts the limit.
- The decision copies hold natural bit order whatever rotation the APP words are stored in. ``tb_ldpc`` compares every copy in natural order against the model, from random starting words.
- The code table is read as a header request and an entry request of at most 192 bytes, which the DMA splits into bursts of at most 16 beats. ``tb_top/ldpc_table_bus_error_1`` and ``tb_top/ldpc_table_bus_error_2`` fail header and entry beats.
- An LDPC position can come back to the walk 16 cycles after its first visit. The walk's interlock covers it, and its checker asserts that no read meets a pending write, in ``tb_top/ldpc_e_sizes`` (E up to 4 N) and every LDPC test.
