Kupang-FEC architecture
=======================

Kupang-FEC is one synchronous block on one clock near 64 MHz, with one active-low asynchronous reset whose release is synchronized inside the block. Software places descriptors in submission rings in system memory and rings a doorbell. The block fetches each descriptor, runs the whole transport block through its transmit or receive path, moves every byte itself over one AXI4 64-bit manager, and writes a completion entry into the queue's completion ring.

::

   AXI4-Lite ──► kfec_csr ◄──► kfec_queue_sched ──► kfec_irq ──► irq_o
                                   │ dispatch: strict priority, CQ credits, four tags
                                   ▼
                             kfec_desc_fetch (read, validate, expand)
                             kfec_ldpc_table_check (LDPC code tables)
                             │                 │                    │
                RX path      ▼                 │ code tables        ▼      TX path
          kfec_rate_recovery (loader)          │                kfec_tx_seg (TB CRC, segmentation, CB CRC)
                 │ LLR buffer, two halves      ▼                    ▼
          kfec_turbo_dec ─ kfec_viterbi ─ kfec_ldpc_dec         kfec_turbo_enc / kfec_cc_enc
          (kfec_iter_ctrl, 2 x kfec_siso, (kfec_ldpc_sched,         ▼
           kfec_qpp_agen, kfec_turbo_mem)  kfec_ldpc_cnu)       kfec_rate_match
                 ▼                                                  │
          kfec_rx_output (CB CRC, TB CRC, pack)                     │
                 ▼                                                  ▼
              kfec_dma_rd / kfec_dma_wr (AXI4 manager, eight bursts each way)

We keep the design an in-order pipeline. The dispatcher picks the lowest-numbered enabled queue that has a descriptor and a free completion slot, gives the job one of four in-flight tags, and hands it to the descriptor fetch unit. Valid transmit and receive jobs run side by side in their paths. The completion writer retires tags in dispatch order, so the jobs of one queue complete in the order they were submitted. A tag is reused only after its completion entry has its write response, so no stage can still hold it.

Units
-----

=====================  ====================================================================
unit                   job
=====================  ====================================================================
register file          AXI4-Lite registers, queue state machines, ring indices (``kfec_csr``)
queues                 dispatch, tags, kill vector, result table, completion writer (``kfec_queue_sched``)
interrupt              coalescing by count, timer and full CQ, W1C status, level output (``kfec_irq``)
descriptor fetch       64-byte fetch, validation, LDPC code-table read and check, job record (``kfec_desc_fetch``, ``kfec_ldpc_table_check``)
DMA                    read and write engines with byte realignment and bus-error handling (``kfec_dma_rd``, ``kfec_dma_wr``)
transmit path          TB gather, CRC, segmentation, encoders, rate matcher, packing (``kfec_tx_path``)
receive path           loader with HARQ combining, LLR buffer, the three decoders, output (``kfec_rx_path``)
turbo decoder          two radix-4 engines in max-log-MAP or log-MAP mode, QPP banking, memories, iteration control (``kfec_turbo_dec``)
Viterbi decoder        64 ACS, tail-biting, three passes (``kfec_viterbi``)
LDPC decoder           layered min-sum over 96 lanes, code-table buffers, decision copies (``kfec_ldpc_dec``)
power                  Q-channel, clock gates, SRAM enables (``kfec_power_ctrl``)
=====================  ====================================================================

Units talk through valid/ready streams of the packed records of ``kfec_pkg``: the dispatch record, the job record, the code-block record, the decoded-block record, the DMA request and beat records, and the job result. A stage never drops a beat it has accepted. Every RAM sits behind ``kfec_ram_1p`` or ``kfec_ram_2p``. Arrays above 4,096 bits map to the IHP SG13G2 SRAM macros, smaller ones to flops, and the memory enable is low in every cycle without an access.

DMA
---

The two engines are the only AXI4 manager. Each client has a fixed AXI ID, so its responses return in order. A read burst is issued only when the client's share of the read buffer can take all of its beats, so ``rready`` never waits for a slow client. A write burst is issued only when all of its data is buffered, so the write channel never waits for a client either. Gather and scatter realign to any byte address, and partial beats use write strobes.

A bus error fails the job of the burst's tag. The engines stop issuing for the tag, finish every burst already issued, end the client's requests with an error flag, and report the address to the queues. A queue abort raises the kill bit of each of the queue's tags, which the engines and every stage treat the same way. Each stage drops a killed job at its next step but still passes the job's end downstream, so that exactly one result reaches the completion writer.

Descriptor fetch
----------------

The fetch keeps two dispatches. It reads the descriptor at the head as one 64-byte burst on read client 0 and may already request the one behind it, whose beats then wait in the read engine until the head has gone to its path. Beats of one client return in request order.

An LDPC decode descriptor that passes its own checks is followed by its code table, read on the same client. The fetch requests the 16-byte header first and checks it against the descriptor in ``kfec_ldpc_table_check``. Two stages form ``N = nb Z``, ``kb Z`` and ``C kb Z`` and test the code limits, the four ``k0`` against ``N`` and the segmentation with ``K+ = kb Z``. A header that fails completes the job with DESC_ERROR, and no entry is read. Otherwise the fetch claims a table buffer in the LDPC decoder with the job's tag, and only after the grant does it request exactly ``2 circulants`` bytes of entries, which the read engine splits into bursts of at most 16 beats.

An entry beat holds four entries. The table check takes a whole beat in one cycle, chaining the four entries through the weight and the column mask of the open block row, and keeps the count of closed block rows and the mask of every column seen. The buffer has one write port, so the fetch writes one entry per cycle and takes the next beat in the cycle that writes the last entry of the one before. The verdict is complete once the last beat has been checked and written. A job that passes goes to the receive path with its table index, the code, ``k0`` of its redundancy version and ``k_plus = kb Z``. A failed check or a bus error on a header or entry beat completes the job, and the fetch frees a claimed buffer in the cycle of the result.

The two table buffers live in the LDPC decoder (``kfec_ldpc_table``), 96 entries each, and each carries the tag of the job that claimed it. A buffer is freed by the fetch after a failed table, by the hand-out of the last code block of its job, by the kill or the retirement of its tag, or by reset, whichever comes first. Retirement is the cycle in which the write response of the tag's completion entry arrives. The decoder stops reading a buffer when its tag is killed, so a freed buffer can be claimed again at once. While both buffers are held, the fetch waits for a grant after the header, and every descriptor behind the job waits with it. The jobs that hold buffers are already past the fetch and free them without software action.

From the check of an LDPC descriptor until its entry request is taken, the fetch requests no descriptor, so the table beats are not queued behind a look-ahead read. A look-ahead read that was requested earlier cannot be taken back. When the header request is taken, the fetch therefore moves its request pointer back to the descriptor behind the head, drops the beats of the look-ahead read, which arrive ahead of the header, and requests that descriptor again behind the table. A bus error on the dropped read stays with the descriptor, whose job then completes with BUS_ERROR. The log-MAP table copy is taken with the first beat that the fetch collects, so a descriptor read again takes its copy at the second read. Descriptors behind turbo, convolutional and encode jobs are not read twice.

Receive path
------------

The loader works one code block at a time. It waits for the next half of the LLR input buffer, gathers the block's LLR bytes into a staging RAM, clears the half or loads it from the HARQ buffer, and walks the circular buffer. Each selected position reads its LLR from the staging RAM at the channel-interleaved position and adds it, with saturation, into the buffer at the de-interleaved position. It then writes the buffer back to the HARQ region and hands the half to the decoder with a code-block record. A HARQ gather is not issued while an earlier HARQ write-back still waits for its write response, because AXI4 does not order a read behind a write to the same address.

The LLR buffer has two halves, so the next block loads while the current one decodes. Each half holds a systematic memory and a parity memory (``{Lp2, Lp1}`` per position), each in four banks, and twelve tail values in flops. Position ``k`` lies in segment half ``h = [k >= M]``, with ``M = K/2`` for turbo and ``ceil(K/2)`` for convolutional blocks, at index ``i = k - hM``, which is bank ``2h + (i mod 2)`` at offset ``i >> 1``. Every bank has one read and one write port, used by whichever of the loader and the decoder owns the half. Read data for both is registered inside the buffer after the half select, two cycles after the read. A bank holds a quarter of the larger of the turbo and the convolutional maximum K, and at least the 288 offsets of the largest LDPC codeword, so a build with a reduced turbo K still takes every convolutional and LDPC block.

A clear writes all eight banks of the half at once, ``ceil(M/2)`` offsets in all (``K/4`` cycles for turbo), and the tail flops two per cycle alongside. The last offset of an odd convolutional ``M`` is included, because the walk need not touch every position and a parity LLR of an earlier job would otherwise stay. The HARQ gather and the write-back move two positions per cycle, ``k`` and ``k + 1`` in banks ``2h`` and ``2h + 1`` at one offset (``M`` is even for turbo). That is six bytes of the HARQ region per cycle, and the tail follows at two values per cycle. Each takes about ``(K + 12)/2`` cycles.

The HARQ gather takes the read beats into a byte queue of 16 bytes, and a beat enters it when it fits behind the pop of the same cycle. That room depends on the pop and, for an LDPC block, on the scan of the codeword, so the ready to the DMA does not come from it. It comes from a flop, with a skid slot of one beat in front of the queue. A beat that arrives while the queue has no room waits in the slot, and the ready is low while the slot is full. Formed from the room, the ready took 3.92 ns through 19 cells from the code-size register and 3.48 ns from the kill input at the slow corner, and from the flop it takes 0.24 ns. Both figures are from ``make synth TOP=kfec_rate_recovery LISTS=kfec_rx`` and OpenSTA's ``report_checks -to`` the port after the fanout buffering of ``syn/sta_report.tcl``. ``kfec_rr_harq_checker`` asserts that every beat taken at the port enters the queue once and in order.

The walk takes two selected positions ``e`` and ``e + 1`` per cycle when they fall in different banks of both the staging RAM and the LLR buffer, and one otherwise. In the interleaved parity part of the circular buffer two consecutive positions are ``Lp1`` and ``Lp2`` of one row (d indices ``i`` and ``i + 1``), or ``Lp2`` of one row and ``Lp1`` of the next (``i + 1`` and ``i + 32``). They therefore never share a bank. The systematic part and the convolutional streams go one position per cycle, because consecutive positions of a column are 32 apart in one bank. A parity column whose first row has ``Lp1`` NULL starts on ``Lp2``, which then pairs with the row below. We measured 12,324 to 12,348 walk cycles for K = 6,144 at rate 1/3 (E = 18,444, 32 columns) over the four redundancy versions, from the start pulse to done, the division included. No make target reports the walk alone. The figure was recorded at commit e294fae, and ``make test TB=top TEST=loader_time`` includes the walk in the loader time.

The staging RAM holds one block in two banks, chosen by ``(r + c) mod 2`` of the row ``r`` and column ``c`` of each LLR in the channel-interleaver matrix. Positions ``e`` and ``e + 1`` of one row are then always in different banks, and across a row end they are when ``cols`` is odd. With an even ``cols`` the walk splits a pair that straddles a row end. Each bank stores its LLRs densely in channel order, eight to a word, so LLR ``(r, c)`` sits at index ``B_b(c) + floor(r/2)`` of its bank ``b``, where ``B_b(c)`` counts the bank's LLRs in the columns left of ``c``. The walk keeps ``B_0`` and ``B_1`` as it steps along a row. The two banks together hold ``E_MAX`` LLRs, as the single RAM did, because the counts of the banks differ by at most one.

The gather finds the bank of each byte without tracking rows and columns. The bank of channel position ``n`` is ``n mod 2``, flipped once after every column of even length. The even columns all have the same length (the first ``Rm`` columns of ``R0 + 1`` when ``R0`` is odd, the others of ``R0`` when it is even). After its own division of ``E`` by ``cols`` and one product ``Rm (R0 + 1)``, both sequential and run while the read request goes out, the gather keeps the next flip and the flip step. A beat of eight bytes meets at most four flips and holds at most five LLRs of one bank, so each bank's packing register of twelve LLRs never overflows. It writes a word whenever eight are ready, and the last partial words after the last beat.

A read-modify-write reads both memories in one cycle and writes the sum two cycles later. A position comes back to the walk no sooner than 24 cycles later and a parity word no sooner than 8, so nothing needs forwarding. An interlock still holds a pick whose buffer word has a write pending. The walk's checker asserts that no read meets a pending write, that the two picks of a cycle use different banks of both memories, and that no pair is taken across a staging-bank collision. Parity words are written with a mask, so a write of ``Lp1`` leaves ``Lp2`` of the same word alone.

An LDPC block uses the same gather, staging RAM, channel de-interleaver and read-modify-write pipeline, with its own position counters (``kfec_rr_ldpc_walk``) in place of the sub-block interleaver. Its circular buffer is the codeword. The walk starts at ``max(k0, F)``, where ``F`` is zero past block 0, steps through the positions in order, and wraps from ``N - 1`` to ``F``, so the filler positions of block 0 are never selected. Codeword position ``p = c Z + r`` lies in bank ``r mod 8`` at offset ``c W + (r >> 3)``, with ``W = ceil(Z/8)``. Banks 0 to 3 are the systematic banks, and banks 4 to 7 are the parity-1 field of parity banks 0 to 3, written with a mask. The parity-2 field and the tail are not used. The counters hold the column, the row and the base ``c W``, so no position needs a multiply or a divide.

The start position and ``F`` are split into column and row by subtracting ``Z`` once per cycle, at most ``nb - 1`` times, from the cycle that starts the clear or the HARQ gather of the half. Both take longer than that, so the split is done before the walk can start. Two consecutive positions lie in rows ``r`` and ``r + 1`` of one column, which are different banks, so the walk takes two per cycle. It takes one when the pair crosses a column end with ``Z mod 8 = 1``, crosses the wrap into a bank that the position before it uses, straddles a staging-bank collision, or when one pick is left.

Every buffer word holds one LDPC position, so a word comes back only when the walk has gone once around the codeword, after ``N - F`` picks. The limits give ``N - F >= mb Z + 1 >= 33``, so a position comes back at least 16 cycles after its first visit at two picks per cycle. The interlock holds a pick only while its word is in the two stages between the read and the write, so it never stalls an LDPC walk, and nothing is forwarded.

The HARQ region of block ``r`` starts at ``harq_addr + r pad8(N)`` and holds the block's ``N`` LLRs in codeword order. A new-data block clears all eight banks of its half at one offset per cycle, ``nb W`` cycles in all, and writes +31 into the filler positions. A combine block gathers the ``N`` bytes in codeword order, two positions per cycle unless they share a bank, and loads the filler positions as +31 whatever the region holds. After the walk the write-back reads the buffer in the same order, two positions per cycle, and writes ``pad8(N)`` bytes, zero-padded, for new data and for combine. The gather still waits for every earlier write-back response.

The code-block record of an LDPC block carries the code, the table index and the early-termination fields. The decoder select of the receive path sends each record to the decoder that its flags name. It offers a record only when neither other decoder holds a block, by which time that decoder has released its half and read its last LLR. The decoder side of the LLR buffer follows the decoder that took the latest block. A block of a dropped LDPC job still goes to the LDPC decoder, because the output unit expects it from there, with one iteration and early termination off. While an LDPC job runs, the loader, the LDPC decoder, the LLR buffer and the output unit have their clocks.

Turbo decoder
~~~~~~~~~~~~~

Two engines split the block into two segments of ``M = K/2`` steps and run in lock-step, two trellis steps (``2k`` and ``2k + 1`` of the segment) per cycle each. Every memory that the engines address per step is split in four banks: position ``x`` lies in bank ``(h, b)`` with segment half ``h = [x >= M]`` and parity ``b = x mod 2``, at offset ``(x mod M) >> 1``. For QPP with ``f1`` odd and ``f2`` even, ``pi(x)`` has the parity of ``x`` and ``pi(x + M) = (pi(x) + M) mod K``. The four reads of a cycle therefore hit the four banks, and per parity the two engines use one offset in opposite halves. This holds for every pair that the descriptor check accepts, whether or not it permutes.

One address generator serves both engines. It runs two recursions, for ``pi(2k)`` and ``pi(2k + 1)``, each stepping by two positions, with increments reduced once per block in four setup cycles, and it is started with every natural half-iteration so that it is ready for the interleaved one. One swap bit per parity steers the crossbar. The encoder uses the same module at one address per cycle. The extrinsic memory (extrinsic and the last decision of each code) uses the four banks.

Each engine runs a forward unit over window ``w`` while its backward unit works on window ``w - 1`` from a window LIFO. A window of 32 steps is 16 pairs. The LIFO carries one entry per pair: the branch inputs of both steps, the forward metrics of the even step relative to state 0, and both write positions, so the backward unit has the address of every extrinsic it writes. The forward unit computes alpha two steps on and the backward unit beta two steps back, each with a four-way add-compare-select per state. The four candidates of a state are grouped by the state between the two steps. The first level compares the two paths through one intermediate state, and the second compares the two winners. Each comparison is then one that a radix-2 step makes, so the spread bound of the specification keeps the 10-bit modulo compare exact. A flat four-way compare would need a bound of its own. For arbitrary metric vectors, candidates through different intermediate states can lie 5G = 635 apart (with the branch-metric spread ``G = 127`` of max-log mode in the specification). Over the paths the decoder can really take they lie at most 381 apart in max-log mode and 388 in log-MAP mode (``make test TB=siso TEST=flat_bound``), so a flat compare would also be exact, but the grouping needs no such argument and fixes the order of the ``max*`` evaluations that the specification defines. The two-step branch sums are registered ahead of each loop, so a loop is one add, two levels of compare and select, and the metric register. The two paths of a first-level compare differ in one step only, where they take branch metrics of opposite index, so that difference is also registered ahead of the loop, and the first level compares two metrics and that offset in one three-input sum, beside the candidate sums. Both units load their start vectors at the input of the metric register, so no select sits inside a loop. With ideal wires at the slow corner each loop should take at most two thirds of the period, and ``make synth`` reports the worst path of each loop by its register. The metrics of the odd step are formed off the loops by one radix-2 step each, beta in the backward unit and alpha in the output unit from the LIFO entry, which keeps the entry at 124 bits. The output unit forms the outputs of both steps per cycle. Both beta vectors are registered between the backward and the output unit, and the output unit takes them relative to state 0 behind those registers, so that the glitches of the loop end there. Everything outside the loops (input saturation, branch metrics, the eight-state maximum trees and the 0.75 scaling) is pipelined. The half-iteration drains before the next one reads, so every extrinsic is read once and written once per half-iteration, and no bank sees two reads or two writes in one cycle.

Log-MAP mode uses the same engines. Each maximum of the recursions, of the odd-step metrics and of the output trees is a ``max*``. It compares and selects as in max-log mode, and beside that the magnitude of the difference, shifted and clamped, selects one of the eight table entries, which is added to the winner. The table reaches the engines as a per-block constant from the code-block record, through the iteration controller, and each engine copies it at the start of a half-iteration. In log-MAP mode the second level of the radix-4 tree compares the two first-level winners with their corrections folded into one three-input sum. The corrected first-level metrics, which the odd-step outputs, the NII store and the LIFO need, are then formed beside the loop rather than in it.

In max-log mode the correction logic holds still. Every ``max*`` keeps two winners: the plain maximum, and a copy for the correction terms that is the maximum in log-MAP mode and zero in max-log mode. The correction adders, the three-input compare and the selects of corrected values work only on these copies and on the corrections, whose lookup is masked and whose table is zeroed in max-log mode, so all of them hold still there. Max-log mode compares the plain winners with a two-input compare, and a select on the registered mode takes the plain maximum at the end of each ``max*``. That select is the only logic the correction adds to a loop in max-log mode. An assertion of the engine checker holds every winner copy and correction at zero in max-log mode, and ``dv/tb_siso/maxlog_hold.sh`` applies a copy without the hold as a deliberate test bug, on which every max-log test of ``tb_siso`` fails that assertion while the decoded values stay the same. The grouping stays exact under ``max*``, because a branch metric added to both arguments passes through it, so the engine still equals two radix-2 steps bit for bit. The output trees pair the states by index, as the specification fixes, because ``max*`` with a quantized table is not associative.

Each engine is built from four units, which are laid out one by one because the engine did not route whole. The forward unit (``kfec_siso_fwd``) holds the branch metrics and the alpha recursion, the backward unit (``kfec_siso_bwd``) the beta recursion and the output unit (``kfec_siso_llr``) the output pipeline. The window unit (``kfec_siso_win``) holds the window LIFO, the NII reads and stores, the segment-end alpha and the engine's busy flag, and ``kfec_siso`` only connects the four. Every signal between two units leaves its unit from a flop, so that the port delays of the layout constraints stand for the wires between them. Each recursion register drives only its own loop, and a copy loaded in parallel with it feeds the LIFO push, the segment-end alpha and the output unit. The backward unit registers the odd-step beta itself, each unit copies the decoding mode at the start, and each forms its busy flop a cycle ahead from its stages. The schedule is that of the single module, so the engine's latency and every output are unchanged (``make test TB=turbo_dec TEST=throughput``, 1,566 cycles per half-iteration).

The iteration controller runs up to ``2 max_iter`` half-iterations and checks each finished hard-decision copy with the CRC unit, eight bits per cycle, while the next half-iteration runs. Two copies alternate. A copy handed to the output is not overwritten until the output releases it.

Both hard-decision copies of one parity share a two-port RAM, copy ``c`` at words ``{c, a}``, which maps to one 512 x 16 SRAM macro per parity. Word ``a`` holds offsets ``8a`` to ``8a + 7`` of both segment halves, half 0 in the low byte. The two engines write one offset of opposite halves per parity in every cycle, so their decisions go in as one write with a bit mask. A natural-order read of a 16-bit word reads one word of both RAMs and registers it before any logic. Below the split word ``K/32`` the word is the half-0 byte. From the split on, half 1 is offset by ``s = (K/4) mod 8`` pair indices, so the low ``s`` bits of each natural word come from the word before it, which the same reader fetched last and keeps in flops. The split word and the two after it take those bits from flops written beside the RAM instead, because a reader may start there (the first word read is ``F >> 4``, at most 3). A reader therefore reads in natural order without gaps in its own stream, which the memory checker asserts, and the read latency stays three cycles.

The CRC check and the decode output share the read port of the two RAMs. The output reads first and the CRC check waits, and the checker asserts one reader per cycle. The copies lie in separate address ranges, and a copy handed to the output or under a CRC check is never the one being written, so a read never meets a write of its own copy.

LDPC decoder
~~~~~~~~~~~~

The decoder runs layered normalized min-sum on 96 lanes, one circulant per cycle, and lane ``r`` serves check row ``r`` of the layer. Its parts are these:

=====================  ====================================================================
part                   job
=====================  ====================================================================
control                channel copy, iterations, early termination, copy choice, hand-out (``kfec_ldpc_ctrl``)
code tables            two table buffers with their tags, claim and free (``kfec_ldpc_table``)
channel copy           LLR buffer half into the APP memory, eight values per cycle (``kfec_ldpc_chan``)
layer scheduler        table walk, hazards, layer hand-over, write-back order (``kfec_ldpc_sched``)
lanes                  shifter, old messages, Q, minima, write-back, and their memories (``kfec_ldpc_cnu``, ``kfec_ldpc_shift``)
decision copies        two copies in natural order, read port (``kfec_ldpc_hd``)
CRC check              early-termination CRC of a copy, eight bits per cycle (``kfec_ldpc_crc_chk``)
=====================  ====================================================================

A circulant goes through these steps:

===========  ===========================================================================================
step         what happens
===========  ===========================================================================================
table read   the scheduler reads the entry (column, shift, last flag), and the circulant's edge signs are read from the sign memory at the same index and registered
issue        the APP word of the block column and the message word of the layer are read
stage 1      the APP word is cyclically shifted, and each lane forms its old message from the stored minimum, second minimum and position and the edge sign (zero in the first iteration)
stage 2      each lane forms ``Q = sat(v - R)`` and updates its sign product, minimum, second minimum, position and the parity of the APP signs read, and ``Q`` goes into the layer FIFO with the sign of ``v``
hand-over    after the layer's last circulant the minima are scaled by 0.75 (rounding half up, capped at 31) into the message memory and a register for the write-back
write-back   one circulant per cycle in read order, each lane adds its new message to ``Q`` from the FIFO with saturation, and the APP word, the new edge signs and, for an information column, the decisions are written
===========  ===========================================================================================

The table RAM's output register is the entry register, so the next entry is read while the current one issues. The shifter is two logarithmic shifters and a lane select, and handles any ``Z`` up to 96: for a shift ``a``, lane ``r < Z - a`` takes lane ``r + a`` of one shifter, and the other lanes take lane ``r + a - Z`` of the other. Its formal proof (``make formal PROOF=ldpc_shift``) covers every ``Z``, shift and lane.

The write-back does not shift a word back. A stored APP word keeps the rotation of the circulant that wrote it last, lane ``r`` holding row ``(r + s) mod Z``, and the scheduler keeps that shift per block column. A read then shifts by the difference ``(s_new - s_stored) mod Z``. The channel copy writes natural order and clears the stored shifts, and the decision copies undo the rotation on their 1-bit path. This saves a 96 x 8-bit shifter on the write path.

There is no forwarding. A block column is marked pending when a circulant of it issues and cleared when its write-back is done, and a circulant whose column is pending waits, with its entry held in the table RAM's output register. A layer of ``d`` circulants issues in ``d`` cycles when no column waits. With the write-back free, its first write comes four cycles after its last issue, and the write-back then takes one column per cycle in table order. When nothing waits, the column at position ``j`` of a layer that started issuing in cycle 0 can therefore be read again from cycle ``d + 4 + j``. The next layer starts issuing in cycle ``d`` and takes its own weight in cycles, unless it reaches a column that an earlier layer has still to write, where its issue waits for that write. A read of the column at position ``j`` of the layer before therefore waits unless it comes at position ``j + 4`` or later of its own layer. Consecutive block rows that share a column, as a dual-diagonal parity part makes them, mostly pay this wait in every iteration. The table order is software's means to reduce it, and any order decodes correctly. The write-back holds the minima of one layer, so a finished layer hands over only when the write-back of the layer before has reached its last column, and the next layer's first circulant holds stage 2 until then. The layer FIFO holds 24 entries, the row limit of 20 plus four, and a full FIFO also holds stage 2. One iteration ends when the last write-back and the last decision write are done, and the next one starts after that.

At the start of a block the channel copy reads the half one offset per cycle, eight LLRs at a time (rows ``8j`` to ``8j + 7`` of a column, in the four systematic banks and the parity-1 fields of the four parity banks), ``nb W`` reads in all, 288 at the limits. It writes each column word into the APP memory when the column's last read returns, with the lanes at or above ``Z`` zero. Layered decoding never reads the channel values again, so the half goes back to the loader in the cycle after the copy ends, and the loader fills it with the next block while this one iterates.

Decisions are written as each information column (``c < kb``) is written back. Two cycles later a 1-bit shifter has turned the lanes into natural order and the ``Z`` bits from bit ``c Z`` are written into up to seven 16-bit words, each in a different one of eight banks, with a bit mask. The write of column ``kb - 1`` also clears the rest of its last word. A column written by several layers is written each time, and every column appears in some block row, so the copy ends the iteration with the signs that the iteration leaves. The output unit and the CRC check read 16-bit words in natural order with a latency of three cycles, the output unit first, and each has its own data register.

Two copies alternate by iteration, and a copy is never written while the output unit holds it or the CRC check reads it. An iteration that would write a copy that the output unit still holds does not start until the output unit releases it. In CRC mode the copy of iteration ``t`` is checked while iteration ``t + 1`` runs, a 16-bit word every two cycles and eight bits per cycle into the CRC, from bit ``F`` to bit ``K - 1``. Iteration ``t + 1`` cannot end before that verdict, so iteration ``t + 2``, which writes the copy of iteration ``t`` again, always starts after it. The wait is needed because a check of ``K`` bits takes about ``K/8`` cycles, which can be more than an iteration of a code with few block rows, and a passing verdict must hand out the bits that were checked. The decoder's checker asserts that no decision is written into a held copy or a copy under check.

At each iteration boundary the control decides, in this order:

* A passing CRC verdict ends the block with the copy checked, also in the middle of the next iteration, which is abandoned.
* A kill of the block's tag ends it.
* After ``max_iter`` iterations it ends, once a check still open has given its verdict.
* In zero-syndrome mode it ends when no layer of the iteration had a lane below ``Z`` with odd parity and no write-back changed the sign of the APP value that its circulant read.
* Otherwise the next iteration starts when its copy is free.

The iterations used go out in the half-iteration field of the decoded-block record. A kill during an iteration flushes the scheduler, the lane pipeline and the decision writes at once, because the tag's table buffer is freed with the kill and can be rewritten by the fetch in the next cycles. The block is then handed out with its last complete copy, or a free copy if no iteration has run, and the output unit drops the bits of a killed job. The channel copy is never cut short, so the half is always released as usual. The hand-out of a job's last block frees its table buffer.

The memories are wide and shallow, and the lanes need a whole word in one cycle. ``kfec_ldpc_ram`` cuts each lane memory into slices of 16 lanes that stay at or below the RAM wrapper's 4,096-bit limit, so they are flops with a clock gate per word, opened only in the cycle that writes it. The edge signs are one array above the limit, which the wrapper maps to SRAM macros. Their read data comes late in the cycle, so they are read with the table entry, a cycle or more ahead of the issue, and reach stage 1 from a register.

=================  ====================================================  ===================================================
memory             size                                                  built as
=================  ====================================================  ===================================================
APP                24 block columns x 96 lanes x 8 bits (18,432 bits)    flops, six slices of 24 x 128 bits, a gate per word
check messages     12 block rows x 96 lanes x 15 bits (17,280 bits)      flops, six slices of 12 x 240 bits, a gate per word
edge signs         96 circulants x 96 bits (9,216 bits)                  three 256 x 32 SRAM macros
layer FIFO         24 entries x 96 lanes x 9 bits (20,736 bits)          flops, six slices of 24 x 144 bits, a gate per word
decision copies    8 banks x 32 words x 16 bits (4,096 bits)             flops, a gate per word
code tables        2 x 96 entries x 13 bits (2,496 bits)                 flops, a gate per four words
=================  ====================================================  ===================================================

A message word holds the scaled minimum, the scaled second minimum and the position of the minimum, five bits each. A layer FIFO entry holds ``Q`` and the sign of the APP value read, for the zero-syndrome test. A copy takes 15 rows of each decision bank, 1,920 bits.

Decode output
~~~~~~~~~~~~~

The output unit takes blocks in job order, each from the decoder of its job (turbo, Viterbi or LDPC) as the loader's job record names it. It reads an LDPC copy as it reads a turbo copy, in natural order from the word that holds bit ``F``, and releases it when the block's last read has returned. An LDPC ``K = kb Z`` need not be a multiple of 8. The last byte of such a block holds ``K mod 8`` bits, and when ``C > 1`` the CB CRC starts inside a byte. The CB CRC takes every bit from ``F`` to ``K - 1``, while the TB CRC and the payload take only the bits of that byte below ``K - 24``.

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

Every unit but the LLR buffer sits behind ``kfec_unit_clock``, which holds a ``kfec_clock_gate`` and a hangover of ``HOLD`` cycles, two by default. The hangover covers flags that fall a cycle after busy, such as the write engine's done pulses and the fetch result. Its reset value runs the unit clock for the first two cycles after reset, when the units' reset-release flops rise (the DMA engines' two-stage ``live_q``). The register bank, the scheduler and the statistics use ``HOLD = 0``, because their enables already cover every cycle in which they work. Their clocks run in reset and for exactly one edge after it. The LLR buffer has a bare ``kfec_clock_gate`` in ``kfec_rx_path``, enabled whenever the loader or a decoder has its clock, since those enables already carry their hangover. The scan-test enable is tied low, because the block has no scan port yet.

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
LDPC decoder         its busy flag (a block in hand, hard-decision reads in flight, a table buffer held), a code-block record, an output read or release, a claim, entry write or free from the fetch, any retirement, any kill
decode output        its busy flag, a decoded block from any of the three decoders, a hard-bit write done, any kill
LLR buffer           the clock enable of the loader or of any decoder
===================  ============================================================================

The decoder select of the receive path sits on the LLR buffer's clock. The LDPC decoder's clock also runs while it holds a table buffer, so that it sees the kill or retirement that frees the buffer. It therefore runs through an LDPC job from the table claim on, even while the loader works on the first block. While the receive path holds only LDPC jobs, the turbo and Viterbi clocks stay off except on a kill. The register bank, the scheduler with its completion writer, and the statistics wake on their own accesses and work, inside ``kfec_csr`` and ``kfec_queue_sched``. A kill lasts until the job's completion entry is issued, so waking every unit on any kill costs a few hundred cycles per abort and saves a per-tag match in each unit.

Arrays at or below the wrapper's macro threshold are flops, and each word, or a small group of words, has its own ``kfec_clock_gate`` opened only in the cycle that writes it, with the write mask selecting bits inside the word. The group size balances the gate's own clock pin against the flops it clocks. Every array of the design then has one gate per word, except the LDPC code-table buffers (192 words of 13 bits), which have one per four words. The window LIFOs (two engines of 32 entries of 124 bits) then clock one entry per cycle instead of all 32. The read multiplexer of a flop array selects by the lowest address bit in its first level, so the LIFO stores its entries at bit-reversed addresses. The window half, which holds for a window, then drives the first level, and the pair index, which counts down on every read, switches only the last levels. The backward unit takes each entry straight from the array's read register. The NII read of a window's start vector goes out a cycle before the window's first LIFO read, and the window unit registers the selected vector, so that entry and vector reach the backward unit in the same cycle.

Every SRAM macro sits on its unit's gated clock. The macros have no retention pin, so their low-power state is memory enable low with the clock stopped. The RAM wrappers hold the enable low in every cycle without an access, and the gate stops the clock when the unit has no work.

``kfec_clock_gate_checker`` is bound on the unit clocks of the fetch, the two DMA engines, the transmit path, the loader, the turbo, Viterbi and LDPC decoders and the output unit, and asserts that no output of the unit changes between two cycles in which its enable is low. With the real gate in simulation this holds by construction for outputs driven by the unit's flops, so it mainly guards outputs decoded from the unit's state and inputs. Outputs that follow the inputs of another unit alone are left out of its vector.

Budgets
-------

========================================  ===========================================================================
target                                    how it is met
========================================  ===========================================================================
64 MHz at the slow corner                 RAM outputs registered (the LLR buffer's inside the buffer, after its half select), ACS loops of one add and two compare-select levels, pipelined LLR trees, and CRC 8 bits per cycle. In the LDPC decoder the shifter and the minima sit in separate stages, and the edge-sign macros are read with the table entry
K = 6,144, 8 iterations, 52,000 cycles    16 half-iterations of 1,536 step pairs plus window latency and drain, each within 1,620 cycles
the same, 28,000 cycles (radix-4 budget)  as above, with the loader and the DMA hidden behind decoding
loader, K = 6,144, 24,000 cycles          clear in ``K/4`` cycles, HARQ gather and write-back two positions per cycle, walk two positions per cycle where the banks allow
LDPC decoder alone, 2,400 cycles          for ``N = 2,304`` at rate 1/2, ``Z = 96``, eight fixed iterations, channel copy included: the copy in 288 reads of eight LLRs, one circulant per cycle with each layer's write-back under the next layer's reads, a wait only where a read meets a column that an earlier layer has still to write or a layer waits to hand over, and no CRC check with early termination off
LDPC back to back, 4,000 cycles           per block of the same code, new data and combine, DMA included: the half goes back after the channel copy, so the LLR gather, walk and HARQ traffic of the next block run while this one iterates, at up to two positions per cycle, and the output unit drains a copy while the next block decodes
========================================  ===========================================================================

Layout constraints
------------------

The block is laid out unit by unit, and every unit sits behind its own clock gate, so a unit's ports stand for the wires to other units and for the skew between their clocks. Every unit is laid out from one set of constraints (``syn/constraint.sdc``), with the port delays below relative to the edge at the unit's own clock port:

==============================  ===============  ===========================================================================
constraint                      value            meaning
==============================  ===============  ===========================================================================
input delay, maximum            0.30 of period   logic and wire before the input (4.68 ns)
output delay, maximum           0.30 of period   logic and wire after the output
output delay, minimum           -0.40 ns         every output holds its value for 0.40 ns after the edge
input delay, minimum            0.10 ns          every input may change 0.10 ns after the edge
skew between unit clocks        0.30 ns          the difference of the two minimum delays, which the clock tree above the units must meet
input drive                     ``sg13g2_buf_2`` the port buffer of the unit before
output load                     0.02 pF          about 100 um of wire into the next unit's port buffer
==============================  ===============  ===========================================================================

Each unit may therefore take 0.70 of the period on either side of a port, and a path between two units meets the clock only where the driving unit's part fits the 0.30 of the period that the receiving unit leaves for it, wire and skew included. That holds for an output driven from a flop, and most outputs are. A unit's hold repair and routed report cover its boundaries against the minimum delays, and ``make pnr`` lists the worst hold paths from the inputs and to the outputs on their own lines. The LDPC shifter, which has no clock, takes its maximum shares from its place in the decoder (``syn/config.mk``) and the minimum delays above.
