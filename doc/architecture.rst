Kupang-FEC architecture
=======================

Kupang-FEC is one synchronous block on one clock near 64 MHz, with one active-low asynchronous reset whose release is synchronized inside the block. Software places descriptors in submission rings in system memory and rings a doorbell. The block fetches each descriptor, runs the whole transport block through its transmit or receive path, moves every byte itself over one AXI4 64-bit manager, and writes a completion entry into the queue's completion ring.

::

   AXI4-Lite ──► kfec_csr ◄──► kfec_queue_sched ──► kfec_irq ──► irq_o
                                   │ dispatch: strict priority, CQ credits, four tags
                                   ▼
                             kfec_desc_fetch (read, validate, expand)
                             │                    │
                RX path      ▼                    ▼      TX path
          kfec_rate_recovery (loader)        kfec_tx_seg (TB CRC, segmentation, CB CRC)
                 │ LLR buffer, two halves          ▼
          kfec_turbo_dec ─ kfec_viterbi      kfec_turbo_enc / kfec_cc_enc
          (kfec_iter_ctrl, 2 x kfec_siso,          ▼
           kfec_qpp_agen, kfec_turbo_mem)    kfec_rate_match
                 ▼                                 │
          kfec_rx_output (CB CRC, TB CRC, pack)    │
                 ▼                                 ▼
              kfec_dma_rd / kfec_dma_wr (AXI4 manager, eight bursts each way)

We keep the design an in-order pipeline. The dispatcher picks the lowest-numbered enabled queue that has a descriptor and a free completion slot, gives the job one of four in-flight tags, and hands it to the descriptor fetch unit. Valid transmit and receive jobs run side by side in their paths. The completion writer retires tags in dispatch order, so the jobs of one queue complete in the order they were submitted. A tag is reused only after its completion entry has its write response, so no stage can still hold it.

Units
-----

=====================  ====================================================================
unit                   job
=====================  ====================================================================
register file          AXI4-Lite registers, queue state machines, ring indices (``kfec_csr``)
queues                 dispatch, tags, kill vector, result table, completion writer (``kfec_queue_sched``)
interrupt              coalescing by count and timer, W1C status, level output (``kfec_irq``)
descriptor fetch       64-byte fetch, validation, job record (``kfec_desc_fetch``)
DMA                    read and write engines with byte realignment and bus-error handling (``kfec_dma_rd``, ``kfec_dma_wr``)
transmit path          TB gather, CRC, segmentation, encoders, rate matcher, packing (``kfec_tx_path``)
receive path           loader with HARQ combining, LLR buffer, turbo decoder, output (``kfec_rx_path``)
turbo decoder          two max-log-MAP engines, QPP banking, memories, iteration control (``kfec_turbo_dec``)
Viterbi decoder        64 ACS, tail-biting, three passes (``kfec_viterbi``)
power                  Q-channel, clock gates, SRAM enables (``kfec_power_ctrl``)
=====================  ====================================================================

Units talk through valid/ready streams of the packed records of ``kfec_pkg``: the dispatch record, the job record, the code-block record, the decoded-block record, the DMA request and beat records, and the job result. A stage never drops a beat it has accepted. Every RAM sits behind ``kfec_ram_1p`` or ``kfec_ram_2p``. Arrays above 4,096 bits map to the IHP SG13G2 SRAM macros, smaller ones to flops, and the memory enable is low in every cycle without an access.

DMA
---

The two engines are the only AXI4 manager. Each client has a fixed AXI ID, so its responses return in order. A read burst is issued only when the client's share of the read buffer can take all of its beats, so ``rready`` never waits for a slow client. A write burst is issued only when all of its data is buffered, so the write channel never waits for a client either. Gather and scatter realign to any byte address, and partial beats use write strobes.

A bus error fails the job of the burst's tag. The engines stop issuing for the tag, finish every burst already issued, end the client's requests with an error flag, and report the address to the queues. A queue abort raises the kill bit of each of the queue's tags, which the engines and every stage treat the same way. Each stage drops a killed job at its next step but still passes the job's end downstream, so that exactly one result reaches the completion writer.

Receive path
------------

The loader works one code block at a time. It waits for the next half of the LLR input buffer, gathers the block's LLR bytes into a staging RAM, clears the half or loads it from the HARQ buffer, and walks the circular buffer. Each selected position reads its LLR from the staging RAM at the channel-interleaved position and adds it, with saturation, into the buffer at the de-interleaved position. It then writes the buffer back to the HARQ region and hands the half to the decoder with a code-block record. A HARQ gather is not issued while an earlier HARQ write-back still waits for its write response, because AXI4 does not order a read behind a write to the same address.

The LLR buffer has two halves, so the next block loads while the current one decodes. Each half holds a systematic memory and a parity memory (``{Lp2, Lp1}`` per position), each in four banks, and twelve tail values in flops. Position ``k`` lies in segment half ``h = [k >= M]``, with ``M = K/2`` for turbo and ``ceil(K/2)`` for convolutional blocks, at index ``i = k - hM``, which is bank ``2h + (i mod 2)`` at offset ``i >> 1``. Every bank has one read and one write port, used by whichever of the loader and the decoder owns the half. Read data for both is registered inside the buffer after the half select, two cycles after the read. A bank holds a quarter of the larger of the turbo and the convolutional maximum K, so a build with a reduced turbo K still takes every convolutional block.

A clear writes all eight banks of the half at once, ``ceil(M/2)`` offsets in all (``K/4`` cycles for turbo), and the tail flops two per cycle alongside. The last offset of an odd convolutional ``M`` is included, because the walk need not touch every position and a parity LLR of an earlier job would otherwise stay. The HARQ gather and the write-back move two positions per cycle, ``k`` and ``k + 1`` in banks ``2h`` and ``2h + 1`` at one offset (``M`` is even for turbo). That is six bytes of the HARQ region per cycle, and the tail follows at two values per cycle. Each takes about ``(K + 12)/2`` cycles.

The walk takes two selected positions ``e`` and ``e + 1`` per cycle when they fall in different banks of both the staging RAM and the LLR buffer, and one otherwise. In the interleaved parity part of the circular buffer two consecutive positions are ``Lp1`` and ``Lp2`` of one row (d indices ``i`` and ``i + 1``), or ``Lp2`` of one row and ``Lp1`` of the next (``i + 1`` and ``i + 32``). They therefore never share a bank. The systematic part and the convolutional streams go one position per cycle, because consecutive positions of a column are 32 apart in one bank. A parity column whose first row has ``Lp1`` NULL starts on ``Lp2``, which then pairs with the row below. We measured 12,324 to 12,348 walk cycles for K = 6,144 at rate 1/3 (E = 18,444, 32 columns) over the four redundancy versions, from the start pulse to done, the division included. No make target reports the walk alone. The figure was recorded at commit e294fae, and ``make test TB=top TEST=loader_time`` includes the walk in the loader time.

The staging RAM holds one block in two banks, chosen by ``(r + c) mod 2`` of the row ``r`` and column ``c`` of each LLR in the channel-interleaver matrix. Positions ``e`` and ``e + 1`` of one row are then always in different banks, and across a row end they are when ``cols`` is odd. With an even ``cols`` the walk splits a pair that straddles a row end. Each bank stores its LLRs densely in channel order, eight to a word, so LLR ``(r, c)`` sits at index ``B_b(c) + floor(r/2)`` of its bank ``b``, where ``B_b(c)`` counts the bank's LLRs in the columns left of ``c``. The walk keeps ``B_0`` and ``B_1`` as it steps along a row. The two banks together hold ``E_MAX`` LLRs, as the single RAM did, because the counts of the banks differ by at most one.

The gather finds the bank of each byte without tracking rows and columns. The bank of channel position ``n`` is ``n mod 2``, flipped once after every column of even length. The even columns all have the same length (the first ``Rm`` columns of ``R0 + 1`` when ``R0`` is odd, the others of ``R0`` when it is even). After its own division of ``E`` by ``cols`` and one product ``Rm (R0 + 1)``, both sequential and run while the read request goes out, the gather keeps the next flip and the flip step. A beat of eight bytes meets at most four flips and holds at most five LLRs of one bank, so each bank's packing register of twelve LLRs never overflows. It writes a word whenever eight are ready, and the last partial words after the last beat.

A read-modify-write reads both memories in one cycle and writes the sum two cycles later. A position comes back to the walk no sooner than 24 cycles later and a parity word no sooner than 8, so nothing needs forwarding. An interlock still holds a pick whose buffer word has a write pending. The walk's checker asserts that no read meets a pending write, that the two picks of a cycle use different banks of both memories, and that no pair is taken across a staging-bank collision. Parity words are written with a mask, so a write of ``Lp1`` leaves ``Lp2`` of the same word alone.

Turbo decoder
~~~~~~~~~~~~~

Two engines split the block into two segments of ``M = K/2`` steps and run in lock-step, two trellis steps (``2k`` and ``2k + 1`` of the segment) per cycle each. Every memory that the engines address per step is split in four banks: position ``x`` lies in bank ``(h, b)`` with segment half ``h = [x >= M]`` and parity ``b = x mod 2``, at offset ``(x mod M) >> 1``. For QPP with ``f1`` odd and ``f2`` even, ``pi(x)`` has the parity of ``x`` and ``pi(x + M) = (pi(x) + M) mod K``. The four reads of a cycle therefore hit the four banks, and per parity the two engines use one offset in opposite halves. This holds for every pair that the descriptor check accepts, whether or not it permutes.

One address generator serves both engines. It runs two recursions, for ``pi(2k)`` and ``pi(2k + 1)``, each stepping by two positions, with increments reduced once per block in four setup cycles, and it is started with every natural half-iteration so that it is ready for the interleaved one. One swap bit per parity steers the crossbar. The encoder uses the same module at one address per cycle. The extrinsic memory (extrinsic and the last decision of each code) uses the four banks.

Each engine runs a forward unit over window ``w`` while its backward unit works on window ``w - 1`` from a window LIFO. A window of 32 steps is 16 pairs. The LIFO carries one entry per pair: the branch inputs of both steps, the forward metrics of the even step relative to state 0, and both write positions, so the backward unit has the address of every extrinsic it writes. The forward unit computes alpha two steps on and the backward unit beta two steps back, each with a four-way add-compare-select per state. The four candidates of a state are grouped by the state between the two steps. The first level compares the two paths through one intermediate state, and the second compares the two winners. Each comparison is then one that a radix-2 step makes, so the spread bound of the specification keeps the 10-bit modulo compare exact. A flat four-way compare would need a bound of its own. For arbitrary metric vectors, candidates through different intermediate states can lie 5G = 635 apart (with the branch-metric spread ``G = 127`` of max-log mode in the specification). Over the paths the decoder can really take they lie at most 381 apart in max-log mode and 388 in log-MAP mode (``make test TB=siso TEST=flat_bound``), so a flat compare would also be exact, but the grouping needs no such argument and fixes the order of the ``max*`` evaluations that the specification defines. The two-step branch sums are registered ahead of each loop, so a loop is one add, two levels of compare and select, and the metric register. The two paths of a first-level compare differ in one step only, where they take branch metrics of opposite index, so that difference is also registered ahead of the loop, and the first level compares two metrics and that offset in one three-input sum, beside the candidate sums. Both units load their start vectors at the input of the metric register, so no select sits inside a loop. With ideal wires at the slow corner each loop should take at most two thirds of the period, and ``make synth`` reports the worst path of each loop by its register. The metrics of the odd step are formed off the loops by one radix-2 step each, beta in the backward unit and alpha in the output unit from the LIFO entry, which keeps the entry at 124 bits. The output unit forms the outputs of both steps per cycle. It registers both beta vectors as they leave the backward unit and takes them relative to state 0 behind that register, so that the glitches of the loop end at the register. Everything outside the loops (input saturation, branch metrics, the eight-state maximum trees and the 0.75 scaling) is pipelined. The half-iteration drains before the next one reads, so every extrinsic is read once and written once per half-iteration, and no bank sees two reads or two writes in one cycle.

Log-MAP mode uses the same engines. Each maximum of the recursions, of the odd-step metrics and of the output trees is a ``max*``. It compares and selects as in max-log mode, and beside that the magnitude of the difference, shifted and clamped, selects one of the eight table entries, which is added to the winner. The table reaches the engines as a per-block constant from the code-block record, through the iteration controller, and each engine copies it at the start of a half-iteration. In log-MAP mode the second level of the radix-4 tree compares the two first-level winners with their corrections folded into one three-input sum. The corrected first-level metrics, which the odd-step outputs, the NII store and the LIFO need, are then formed beside the loop rather than in it.

In max-log mode the correction logic holds still. Every ``max*`` keeps two winners: the plain maximum, and a copy for the correction terms that is the maximum in log-MAP mode and zero in max-log mode. The correction adders, the three-input compare and the selects of corrected values work only on these copies and on the corrections, whose lookup is masked and whose table is zeroed in max-log mode, so all of them hold still there. Max-log mode compares the plain winners with a two-input compare, and a select on the registered mode takes the plain maximum at the end of each ``max*``. That select is the only logic the correction adds to a loop in max-log mode. An assertion of the engine checker holds every winner copy and correction at zero in max-log mode, and ``dv/tb_siso/maxlog_hold.sh`` applies a copy without the hold as a deliberate test bug, on which every max-log test of ``tb_siso`` fails that assertion while the decoded values stay the same. The grouping stays exact under ``max*``, because a branch metric added to both arguments passes through it, so the engine still equals two radix-2 steps bit for bit. The output trees pair the states by index, as the specification fixes, because ``max*`` with a quantized table is not associative.

The iteration controller runs up to ``2 max_iter`` half-iterations and checks each finished hard-decision copy with the CRC unit, eight bits per cycle, while the next half-iteration runs. Two copies alternate. A copy handed to the output is not overwritten until the output releases it.

Both hard-decision copies of one parity share a two-port RAM, copy ``c`` at words ``{c, a}``, which maps to one 512 x 16 SRAM macro per parity. Word ``a`` holds offsets ``8a`` to ``8a + 7`` of both segment halves, half 0 in the low byte. The two engines write one offset of opposite halves per parity in every cycle, so their decisions go in as one write with a bit mask. A natural-order read of a 16-bit word reads one word of both RAMs and registers it before any logic. Below the split word ``K/32`` the word is the half-0 byte. From the split on, half 1 is offset by ``s = (K/4) mod 8`` pair indices, so the low ``s`` bits of each natural word come from the word before it, which the same reader fetched last and keeps in flops. The split word and the two after it take those bits from flops written beside the RAM instead, because a reader may start there (the first word read is ``F >> 4``, at most 3). A reader therefore reads in natural order without gaps in its own stream, which the memory checker asserts, and the read latency stays three cycles.

The CRC check and the decode output share the read port of the two RAMs. The output reads first and the CRC check waits, and the checker asserts one reader per cycle. The copies lie in separate address ranges, and a copy handed to the output or under a CRC check is never the one being written, so a read never meets a write of its own copy.

Transmit path
-------------

The transmit path gathers the TB, attaches the TB CRC, inserts filler at the start of block 0, and attaches CRC24B per block when there are several. It encodes one bit per cycle per stream and rate matches each block into an output bit buffer in channel-interleaved order. It packs the coded bits of all blocks into one byte stream.

The path decides a job's start in its launch cycle, where the kill of the job's tag is taken live, and the stages see the start a cycle later from a register. A job killed by then never loads the stages and gives its result at once. A later kill is dropped by each stage at its next step.

Power
-----

The power controller (``kfec_power_ctrl``) runs on the free clock with the AXI4-Lite front end, ``kfec_irq`` and the reset logic. It synchronizes ``qreqn_i`` with ``kfec_sync`` and holds four registered states. EXIT and CONTINUE of the Q-channel are the cycles in which STOPPED or DENIED sees the synchronized request high, and the outputs answer at the next edge.

============  =====================================================================================
state         what happens
============  =====================================================================================
RUN           register port open, and a low synchronized request moves to REQUEST
REQUEST       register port closed (``csr_port_close_i``) while accepted transfers finish, and one cycle after the port holds nothing the controller goes to STOPPED or DENIED
STOPPED       ``qacceptn_o`` low, port closed and every unit clock off, and a high synchronized request moves to RUN
DENIED        ``qdeny_o`` high and port open, and a high synchronized request moves to RUN
============  =====================================================================================

The decision ORs the queues' in-flight and pending flags, the coalescing timers, both DMA engines' busy flags and the busy flags of the descriptor fetch and both paths, in the decision cycle and in the cycle before. ``qacceptn_o`` and ``qdeny_o`` come straight from flops. ``qactive_o`` is the port's ``awvalid``, ``wvalid`` and ``arvalid`` ORed with the registered work flag, so a waiting access raises it with the clock stopped.

For a doorbell taken at the last open edge, the answer comes at the seventh clock edge after the first edge that samples ``qreqn_i`` low. The seven edges are two synchronizer edges, the edge into REQUEST, the write taking effect, its response, the edge that sees the port empty, and the decision. The scheduler shows the doorbell's descriptor in the cycle of the write response, two cycles before the decision. With an empty port the answer comes at the fifth edge. ``make test TB=top TEST=q_doorbell_sweep`` prints the edges of every answer and measures both figures. A write whose data follows its address by a cycle adds one edge, which is the eighth and still inside the specified bound.

Unit clocks
~~~~~~~~~~~

Each unit sits behind ``kfec_unit_clock``, which holds a ``kfec_clock_gate`` and a hangover of ``HOLD`` cycles, two by default. The hangover covers flags that fall a cycle after busy, such as the write engine's done pulses and the fetch result. Its reset value runs the unit clock for the first two cycles after reset, when the units' reset-release flops rise (the DMA engines' two-stage ``live_q``). The register bank, the scheduler and the statistics use ``HOLD = 0``, because their enables already cover every cycle in which they work. Their clocks run in reset and for exactly one edge after it. The scan-test enable is tied low, because the block has no scan port yet.

===================  ============================================================================
unit clock           wakes on
===================  ============================================================================
descriptor fetch     its busy flag, a dispatch, a descriptor beat, any kill
DMA read engine      its busy flag (entries, bursts outstanding, ``arvalid``), a client request, ``rvalid``, any kill
DMA write engine     its busy flag (entries, bursts outstanding, queued W beats), a client request or beat, ``bvalid``, any kill
transmit path        its busy flag, a job offer, a TB beat, a coded-bit write done, any kill
loader               its busy flag, a job offer, an LLR or HARQ beat, a HARQ write done, any kill
turbo decoder        its busy flag (including the output's hard-decision reads in flight), a code-block record, an output read or release, any kill
Viterbi decoder      its busy flag (including the bit-memory reads in flight), a code-block record, an output read or release, any kill
decode output        its busy flag, a decoded block from either decoder, a hard-bit write done, any kill
LLR buffer           the loader's, the turbo decoder's or the Viterbi decoder's clock enable
===================  ============================================================================

The decoder select of the receive path sits on the LLR buffer's clock. The register bank, the scheduler with its completion writer, and the statistics wake on their own accesses and work, inside ``kfec_csr`` and ``kfec_queue_sched``. A kill lasts until the job's completion entry is issued, so waking every unit on any kill costs a few hundred cycles per abort and saves a per-tag match in each unit.

Arrays at or below the wrapper's macro threshold are flops, and each word, or a small group of words, has its own ``kfec_clock_gate`` opened only in the cycle that writes it, with the write mask selecting bits inside the word. The group size balances the gate's own clock pin against the flops it clocks, so every array of the design has one gate per word. The window LIFOs (two engines of 32 entries of 124 bits) then clock one entry per cycle instead of all 32. The read multiplexer of a flop array selects by the lowest address bit in its first level, so the LIFO stores its entries at bit-reversed addresses. The window half, which holds for a window, then drives the first level, and the pair index, which counts down on every read, switches only the last levels. The backward unit takes each entry straight from the array's read register, and the start vector of a window straight from the NII memory's read port, in the cycle after both reads.

Every SRAM macro sits on its unit's gated clock. The macros have no retention pin, so their low-power state is memory enable low with the clock stopped. The RAM wrappers hold the enable low in every cycle without an access, and the gate stops the clock when the unit has no work.

``kfec_clock_gate_checker`` is bound once per unit clock and asserts that no output of the unit changes between two cycles in which its enable is low. With the real gate in simulation this holds by construction for outputs driven by the unit's flops, so it mainly guards outputs decoded from the unit's state and inputs. Outputs that follow the inputs of another unit alone are left out of its vector.

Budgets
-------

========================================  ===========================================================================
target                                    how it is met
========================================  ===========================================================================
64 MHz at the slow corner                 RAM outputs registered (the LLR buffer's inside the buffer, after its half select), ACS loops of one add and two compare-select levels, pipelined LLR trees, and CRC 8 bits per cycle
K = 6,144, 8 iterations, 52,000 cycles    16 half-iterations of 1,536 step pairs plus window latency and drain, each within 1,620 cycles
the same, 28,000 cycles (radix-4 budget)  as above, with the loader and the DMA hidden behind decoding
loader, K = 6,144, 24,000 cycles          clear in ``K/4`` cycles, HARQ gather and write-back two positions per cycle, walk two positions per cycle where the banks allow
========================================  ===========================================================================
