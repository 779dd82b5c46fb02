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
     - budget corrected; the built loader takes 43,100 cycles per K = 6,144 block because the input buffer has one loader write port, still inside the 49,890-cycle decode
     - ``tb_turbo_dec/throughput``, ``tb_top/fig_throughput`` (49,941 cycles per block with DMA)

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
