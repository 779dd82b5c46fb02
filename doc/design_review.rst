Design review
=============

The plan was reviewed twice before design work, by reviewers who had no part in it and had only the requirements and the plan. They worked concrete cases through it and reported faults they could show. Each row gives the failing case, its severity, what changed, and the test or run that covers it. A test is named ``testbench/test`` as in the ``tests.txt`` files, and a test counts here only where it has been run and passes, or where the known-issues list says otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Descriptor check bounds only the totals: C = 2, K+ = 40, A = 8, L_tb = 0, F = 24 adds up, but block 0 must hold 24 filler and 24 CRC bits in 40, so the payload count underflows and block 1 writes 8 bits before the output buffer
     - high
     - the check also asks A >= 1, C- <= C, C > 1 only when A + L_tb > 6,144, and a first block larger than F + L_cb
     - ``tb_dma/desc_directed``, ``tb_ref/ref_validation``, ``tb_top/desc_errors``
   * - Ring registers rewritable while aborted jobs still owe completions: the CQ moves to a 16-entry ring and three late completions land 3 KB past it
     - high
     - queue states IDLE, ENABLED, DRAINING, ERROR; ring registers change only in IDLE and otherwise answer SLVERR
     - ``tb_plat/ring_rewrite``, ``tb_top/dr2``
   * - A HARQ read overtakes the previous job's write-back: new data then combine on one HARQ buffer, back to back, and the combine reads stale data
     - high
     - a HARQ gather waits until every earlier HARQ write-back has its write response
     - ``tb_top/harq_chain``, ``tb_top/harq_triple``, assertion in ``kfec_rate_recovery_checker``
   * - The Q-channel accept races a register write: a doorbell in the cycle the request is seen makes work pending after the accept
     - medium
     - the register port closes first and accepted transfers finish before the decision, and work seen in either of the two cycles before the decision denies the request
     - ``tb_top/q_doorbell_sweep`` (the doorbell swept over the cycles around the one in which the request is seen), ``tb_top/q_answer_bound``, ``tb_power/*``, the ``power_ctrl`` proof of ``make formal``
   * - CRC early termination with a zero-length or short CRC passes wrong blocks (1.2 % false passes with an 8-bit CRC)
     - high
     - CRC early termination only with a 24-bit CRC, otherwise DESC_ERROR
     - ``tb_dma/desc_directed``, ``tb_ref/ref_validation``, ``tb_top/desc_errors``
   * - Convolutional K restricted to multiples of 8: a 43-bit block is refused
     - medium
     - any K from 16 to 512; the buffer is banked at ceil(K/2) and the TB gather and CRC take a partial last byte
     - ``tb_ref/ref_validation``, ``tb_dma/desc_directed``, ``tb_viterbi/noiseless_all_k``, ``tb_top/cc_sweep``
   * - No write address for the interleaved half-iteration: in window 5 the forward unit reads pi(163) while the backward unit writes j = 156
     - low
     - pi(j) and the bank-swap bit travel through the window LIFO
     - ``tb_turbo_dec/window5``
   * - Early termination by unchanged decisions could never stop before iteration 3
     - medium
     - stop at the end of any iteration i >= 2 whose second-half decisions equal those of i - 1; the 2.5-iteration target is measured with CRC termination
     - ``tb_turbo_dec/et_modes``
   * - Loader and AXI budgets left out the clear, the HARQ gather and the combine case
     - low
     - budget corrected; the loader of release 1.0 took 43,100 cycles per K = 6,144 block because the input buffer had one loader write port, inside its 49,890-cycle decode; the loader now moves two values per cycle
     - ``tb_turbo_dec/throughput``, ``tb_top/fig_throughput`` (25,084 cycles per block with DMA), ``tb_top/loader_time`` (17,752 cycles for new data and 20,074 for a combine with the loader of the radix-4 decoder)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - K = 512, rv 3, E = 300 collects only parity, every L_app is 0, the decisions are all zero, and the CRC of an all-zero block with a zero start is zero, so the job completes OK with a zero payload
     - high
     - every CRC register starts at all ones, in the encoder and the decoder, and filler never enters a CRC; an all-zero block then always fails
     - ``tb_ref/ref_known_answers`` (all-zero blocks fail), ``tb_top/dec_zero_llr`` (all-zero LLRs complete CRC_FAIL, turbo and convolutional)
   * - rv 0 starts the walk at 2R and leaves out 2R systematic bits, so noiseless decoding at E = K + 4 fails
     - high
     - k0 = 24 R rv, so rv 0 sends the whole systematic stream first
     - ``tb_ref/ref_rate_match`` (rv 0 with E = K + 4 selects exactly d0), ``tb_top/dec_k_sweep_even`` and ``tb_top/dec_k_sweep_odd`` (every K decodes noiselessly at rv 0 with E from K + 4)
   * - Ring pointers, phase and undispatched descriptors undefined after an abort and a ring change
     - medium
     - undispatched descriptors stay queued through an abort and run after the next enable; a ring write in IDLE clears both rings' indices and sets the phase to 1
     - ``tb_plat/ring_rewrite``, ``tb_plat/abort``, ``tb_top/dr2``
   * - QACTIVE cannot wake the block once the system has stopped its clock
     - medium
     - ``qactive_o`` takes the register port's valids with no clock in between, and the access completes once the clock runs again and the channel has left STOPPED
     - ``tb_top/q_wakeup`` stops ``clk_i`` after an accept, presents a write, a read and a doorbell, and checks ``qactive_o`` and the completed accesses after the restart

Radix-4 decoder
---------------

The plan for the radix-4 engines, the four-way banks and the faster loader was reviewed before design work by one reviewer who had no part in it, working through ordinary operation, limits and mode changes, and the budgets. The bank claims were checked over every entry of the QPP table, the grouped four-way compare against unbounded radix-2 arithmetic on random runs, the staging banks for every column count, and the walk at K = 6,144 for every redundancy version. No high-severity fault was found.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Clearing a half in K/4 cycles misses the last offset of a convolutional K that is not a multiple of 4: K = 18, M = 9 uses offsets 0 to 4 of each bank, four cycles clear 0 to 3, and with E = 18 over 32 columns the walk touches only d0, so the decoder reads Lp1 and Lp2 at k = 8 and 17 from an earlier job
     - medium
     - the clear writes ``ceil(M/2)`` offsets of every bank, and the banks hold a quarter of the larger of the turbo and the convolutional maximum K
     - ``tb_top/loader_stale_parity`` (K = 18, E = 18 behind jobs that leave strong wrong-sign parity, with inputs chosen so that a stale value at step 8 or 17 changes the decoded bits), ``tb_top/loader_reset``, the clear check of ``kfec_rr_harq_checker``
   * - The read-modify-write distance was overstated: at two positions per cycle a position comes back after 48 positions (convolutional K = 16, 24 cycles) and a parity word after 8 cycles, where the plan claimed 132 positions
     - low
     - the read-modify-write takes two cycles from read to write, parity words are written with lane masks, and ``kfec_rr_walk_checker`` asserts that no read meets a word with a write pending
     - ``tb_top/loader_cc_repeat`` (K = 16 with E 3 to 10 times the 48 positions, inputs chosen so that one lost addition changes the decode), ``tb_top/loader_cc_sizes``, ``tb_top/cover_walk_pairs``
   * - The loader figure of the plan contradicted its budget table (43,100 against 30,100 cycles)
     - low
     - both are stated, as built and as planned, and the new loader is measured against its own budget of 24,000 cycles
     - ``tb_top/loader_time``
