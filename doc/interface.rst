Kupang-FEC interface specification
==================================

Kupang-FEC is one synchronous block with one clock and one active-low asynchronous reset. Software programs it through an AXI4-Lite register port and builds descriptors and rings in system memory, which the block reads and writes through its AXI4 manager. Everything visible at the ports is specified here, including the outcome wherever two requests meet on one register or resource. The bit-level rules of coding and decoding are in the specification.

Ports
-----

All ports are synchronous to ``clk_i`` except ``rst_ni`` and ``qreqn_i``.

=====================  =====  ======  ============================================================
port                   dir    width   meaning
=====================  =====  ======  ============================================================
``clk_i``              in     1       clock, 64 MHz nominal
``rst_ni``             in     1       asynchronous reset, active low; release is synchronized inside
``s_axil_aw*``         in     12      AXI4-Lite write address (``awvalid``, ``awready``, ``awaddr[11:0]``, ``awprot[2:0]``)
``s_axil_w*``          in     32      AXI4-Lite write data (``wvalid``, ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``)
``s_axil_b*``          out    2       AXI4-Lite write response (``bvalid``, ``bready``, ``bresp[1:0]``)
``s_axil_ar*``         in     12      AXI4-Lite read address (``arvalid``, ``arready``, ``araddr[11:0]``, ``arprot[2:0]``)
``s_axil_r*``          out    32      AXI4-Lite read data (``rvalid``, ``rready``, ``rdata[31:0]``, ``rresp[1:0]``)
``m_axi_aw*``          out    64      AXI4 write address (``awid[1:0]``, ``awaddr[63:0]``, ``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``, ``awlock``, ``awcache[3:0]``, ``awprot[2:0]``, ``awvalid``, ``awready``)
``m_axi_w*``           out    64      AXI4 write data (``wdata[63:0]``, ``wstrb[7:0]``, ``wlast``, ``wvalid``, ``wready``)
``m_axi_b*``           in     2       AXI4 write response (``bid[1:0]``, ``bresp[1:0]``, ``bvalid``, ``bready``)
``m_axi_ar*``          out    64      AXI4 read address (``arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``, ``arvalid``, ``arready``)
``m_axi_r*``           in     64      AXI4 read data (``rid[1:0]``, ``rdata[63:0]``, ``rresp[1:0]``, ``rlast``, ``rvalid``, ``rready``)
``irq_o``              out    1       level interrupt
``qreqn_i``            in     1       Q-channel quiescence request, active low, asynchronous
``qacceptn_o``         out    1       Q-channel accept, active low
``qdeny_o``            out    1       Q-channel deny
``qactive_o``          out    1       Q-channel activity
=====================  =====  ======  ============================================================

While ``rst_ni`` is low, and in the first cycle after the internal reset releases, the block drives no valid and no ready on any AXI channel. Outstanding AXI transactions are abandoned by a reset, so the interconnect must be reset with the block.

Parameters
~~~~~~~~~~

``kfec_top`` has one parameter:

==============  =======  ========  ===================================================================
parameter       default  range     meaning
==============  =======  ========  ===================================================================
``LDPC_LANES``  96       8 to 96   lanes of the LDPC decoder, and the largest ``z`` of a code table
==============  =======  ========  ===================================================================

The delivered configuration has 96 lanes, and everything else in this document holds for any value. A build with fewer lanes decodes the same codes up to its lane count. A code table with ``z`` above it fails the table checks (see `Reading and checking`_) and completes with DESC_ERROR, like any other table outside the limits. ``make lint`` checks builds at 96 and at 16 lanes. The tests run at 96 lanes only, so the refusal of a larger ``z`` has not been simulated.

AXI4 manager
~~~~~~~~~~~~

Every burst is INCR with ``size`` 3 (8 bytes), at most 16 beats, and never crosses a 4 KB boundary. ``lock`` is 0, ``cache`` is ``0011`` and ``prot`` is ``000``. The manager has at most eight read bursts and eight write bursts outstanding. Each client has a fixed ID, so the responses of one client return in order:

====  ==========================  =========================
ID    read client                 write client
====  ==========================  =========================
0     descriptor fetch            HARQ write-back
1     LLR gather                  hard-bit output
2     HARQ gather                 coded-bit output
3     TB gather                   completion entries
====  ==========================  =========================

The descriptor fetch also reads the code tables of LDPC jobs. Write data is sent in the order of the write addresses. Partial beats use ``wstrb``, so the block writes only the bytes of the buffers that it owns. The manager may hold ``rready`` and ``bready`` low for a while. A response of SLVERR or DECERR fails the job that issued the burst (see `Errors`_).

AXI4-Lite register port
~~~~~~~~~~~~~~~~~~~~~~~

Registers are 32 bits wide at word addresses, and address bits 1:0 are ignored. A write must have ``wstrb = 1111``. A write with any other strobe, a write to a read-only or unmapped address, and a write that the register's rules refuse complete with SLVERR and change nothing. A read of an unmapped address returns zero with SLVERR. A read returns the register as it is in the cycle after its ``AR`` handshake, so it sees every write whose ``s_axil_bvalid_o`` was first high by then. When a read and a write are accepted in the same cycle, the read returns the value from before the write.

Register map
------------

Global registers
~~~~~~~~~~~~~~~~

=======  ==============  ======  ==========================================================
offset   name            access  fields
=======  ==============  ======  ==========================================================
0x000    ``ID``          RO      ``0x4B464543``
0x004    ``VERSION``     RO      ``0x00010002``
0x010    ``IRQ_STATUS``  W1C     [3:0] ``CQ_DONE`` per queue, [7:4] ``Q_ERROR`` per queue
0x014    ``IRQ_ENABLE``  RW      [7:0], same layout
0x020    ``LOGMAP0``     RW      log-MAP correction table 0, fields below
0x024    ``LOGMAP1``     RW      log-MAP correction table 1
0x028    ``LOGMAP2``     RW      log-MAP correction table 2
0x02C    ``LOGMAP3``     RW      log-MAP correction table 3
=======  ==============  ======  ==========================================================

``irq_o`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. A hardware set and a software clear of the same bit in one cycle leave the bit set.

Log-MAP correction tables
~~~~~~~~~~~~~~~~~~~~~~~~~

Each ``LOGMAP`` register holds one correction table of the turbo decoder's log-MAP mode:

=========  ========  ==============================================
bits       field     meaning
=========  ========  ==============================================
3i+2:3i    ``T[i]``  correction entry i (0 to 7), unsigned
25:24      ``S``     index shift
31:26                ignored on a write, read zero
=========  ========  ==============================================

Every write with a full strobe is accepted. All four registers reset to ``0x01000253`` (``S`` = 1, ``T`` = 3, 2, 1, 1, 0, 0, 0, 0), the table for the channel LLR scale of the specification, so a job needs only ``flags[3]`` to use it. The specification says how the decoder applies a table.

A turbo decode job whose descriptor has ``flags[3]`` set is decoded in log-MAP mode with the table of ``LOGMAP0`` to ``LOGMAP3`` that ``flags[5:4]`` selects. The descriptor fetch copies that register into the job in the copy cycle, which is the cycle in which it takes the descriptor's first eight bytes (``opcode`` and ``flags``) from the read engine. The job keeps its copy to the end, and later writes never change it. A register write takes effect at the clock edge at which its write response becomes valid, and ``s_axil_bvalid_o`` is first high two cycles after the cycle of the later of the write's ``AW`` and ``W`` handshakes. A job sees exactly the writes whose ``s_axil_bvalid_o`` was first high in the copy cycle or in an earlier cycle.

The copy cycle is the fourth cycle after the cycle in which the first beat of the descriptor's read burst (``rid`` 0) is accepted on ``m_axi_r``, when no other read data is waiting in the block and the descriptor fetch holds no earlier descriptor. Otherwise it is later, because the read engine may pass on beats of other reads first and the fetch takes a descriptor only after the job before it has gone to its path. A descriptor whose read was already requested when the fetch requests the code table of the LDPC decode job ahead of it has the beats of that read dropped and is read again behind the table. Its copy cycle then follows the first beat of the second read by the same rule. It always comes before ``SQ_HEAD`` moves past the descriptor and before the first read of the job's LLRs.

Software cannot know when a queued descriptor will be read. To use another table for new jobs, it writes a register that no queued descriptor selects, and only then submits the descriptors that select it. Once ``SQ_HEAD`` has moved past every descriptor that selects a register, a write to that register no longer reaches any of their jobs.

Queue registers
~~~~~~~~~~~~~~~

Queue ``q`` (0 to 3) has its registers at ``0x100 + 0x80 q``:

=======  ================  =========  ======================================================
offset   name              access     fields
=======  ================  =========  ======================================================
0x00     ``SQ_BASE_LO``    RW, IDLE   [31:6] bits 31:6 of the SQ base; bits 5:0 read zero
0x04     ``SQ_BASE_HI``    RW, IDLE   bits 63:32 of the SQ base
0x08     ``CQ_BASE_LO``    RW, IDLE   [31:4] bits 31:4 of the CQ base; bits 3:0 read zero
0x0C     ``CQ_BASE_HI``    RW, IDLE   bits 63:32 of the CQ base
0x10     ``RING_SIZE``     RW, IDLE   [3:0] ``SQ_LOG2``, [11:8] ``CQ_LOG2``, each 1 to 8
0x14     ``SQ_TAIL``       RW         [7:0] doorbell: index of the next free SQ entry
0x18     ``SQ_HEAD``       RO         [7:0] index of the oldest SQ entry not yet read
0x1C     ``CQ_TAIL``       RO         [7:0] index of the next CQ entry to be written
0x20     ``CQ_HEAD``       RW         [7:0] index of the oldest CQ entry not yet consumed
0x24     ``CTRL``          RW         [0] ``ENABLE``, [1] ``ABORT`` (write 1, reads 0)
0x28     ``STATUS``        RO         [1:0] ``STATE``, [6:4] ``IN_FLIGHT``, [15:8] ``DROPPED``, [16] ``PHASE``
0x2C     ``COAL_COUNT``    RW         [7:0] completions per interrupt (0 acts as 1)
0x30     ``COAL_TIMER``    RW         [23:0] clock ticks from the first unsignalled completion (0 = off)
0x34     ``ERR_ADDR_LO``   RO         bits 31:0 of the address of the queue's last bus error
0x38     ``ERR_ADDR_HI``   RO         bits 63:32
0x3C     ``ERR_INFO``      RO         [7:0] SQ index of the failing job, [10:8] kind, [31] valid
=======  ================  =========  ======================================================

Every register resets to zero except ``ID``, ``VERSION``, the four ``LOGMAP`` registers (``0x01000253``), ``RING_SIZE`` (``0x101``, the smallest legal rings) and ``STATUS.PHASE`` (1). ``STATE`` is 0 IDLE, 1 ENABLED, 2 DRAINING or 3 ERROR. The ``ERR_INFO`` kind is 1 for a descriptor fetch, 2 for a data read, 3 for a data write and 4 for a completion write. Every failing burst of the queue loads ``ERR_ADDR`` and ``ERR_INFO``, a read burst at its last beat and a write burst at its response, so after a job with several failing bursts they describe the last of them. When a read burst and a write burst of the queue fail at the same clock edge, the write is recorded. Bits of ``RING_SIZE`` outside its two fields are ignored and read zero. Offsets 0x40 to 0x7F hold the statistics below.

Statistics
~~~~~~~~~~

Each queue has five 32-bit counters at the offsets below, within its register block. A counter changes in the cycle in which the queue's ``CQ_TAIL`` advances after a completion entry's write response, by the fields of that entry. A job retired without an entry (a queue in ERROR, see ``DROPPED``) is not counted.

=======  ====================  ======  ================================================================
offset   name                  access  counts
=======  ====================  ======  ================================================================
0x40     ``STAT_JOBS``         RW      completion entries written
0x44     ``STAT_CBS``          RW      code blocks, the sum of the entries' ``cb_count``
0x48     ``STAT_CRC_FAIL``     RW      entries with status CRC_FAIL
0x4C     ``STAT_ERRORS``       RW      entries with status DESC_ERROR or BUS_ERROR
0x50     ``STAT_HALF_ITERS``   RW      half-iterations (iterations of LDPC jobs), the sum of the entries' ``half_iters``
0x7C     ``STAT_CLEAR``        WO      [0] write 1 to clear the five counters of the queue; reads zero
=======  ====================  ======  ================================================================

Every counter saturates at ``0xFFFFFFFF`` and resets to zero. Only a reset, a write or a clear sets it back, so a write to the ring registers leaves it as it is. An entry whose write fails is not counted, because ``CQ_TAIL`` does not advance. ABORTED entries count in ``STAT_JOBS``, ``STAT_CBS`` and ``STAT_HALF_ITERS`` only.

A write loads the written value and can be made in any queue state. Bits 31:1 of ``STAT_CLEAR`` are ignored, and a write with bit 0 low changes nothing and completes with OKAY. A write or a clear takes effect at the clock edge at which its write response becomes valid, and an update at the edge at which ``CQ_TAIL`` advances. When the two fall on one edge, the counter takes the written value (zero for a clear) plus the update, saturated, so no completion is lost.

Offsets 0x54 to 0x78 are reserved. A read returns zero with SLVERR and a write completes with SLVERR, like any unmapped address.

Rings
-----

An SQ holds ``2^SQ_LOG2`` descriptors of 64 bytes and a CQ holds ``2^CQ_LOG2`` entries of 16 bytes. Indices run modulo the ring size. Bits of ``SQ_TAIL`` at and above ``SQ_LOG2``, and of ``CQ_HEAD`` at and above ``CQ_LOG2``, are ignored on a write and read zero. A ring is empty when head equals tail, and one slot is always left empty, so a ring of ``n`` entries holds at most ``n - 1``. Software writes descriptors at ``SQ_TAIL`` and then writes the new tail. The block reads descriptor ``SQ_HEAD`` and advances ``SQ_HEAD`` once the descriptor has been read, so software may reuse every entry before ``SQ_HEAD``. The block writes completion entries at ``CQ_TAIL``. Software consumes them and writes ``CQ_HEAD``.

Queue states
~~~~~~~~~~~~

A queue leaves reset in IDLE with every index zero and ``PHASE`` 1.

* IDLE to ENABLED: write ``ENABLE = 1``.
* ENABLED to DRAINING: write ``ENABLE = 0`` (in-flight jobs finish normally) or ``ABORT = 1`` (in-flight jobs complete ABORTED). Dispatch stops at once.
* DRAINING to IDLE: when no job of the queue is in flight and no completion is pending.
* ENABLED to ERROR: a completion write of the queue fails. Its later in-flight jobs are retired without a CQ entry and counted in ``DROPPED``.
* ERROR to DRAINING: write ``ENABLE = 0`` or ``ABORT = 1``.

``ABORT = 1`` in DRAINING marks the queue's remaining in-flight jobs aborted. A write with both ``ENABLE`` and ``ABORT`` set acts as ``ABORT = 1`` alone in every state, and completes with OKAY. ``ABORT = 1`` in IDLE has no effect. ``CTRL.ENABLE`` reads 1 in ENABLED and ERROR. A completion write that fails while the queue is DRAINING leaves it DRAINING, and its later jobs are dropped and counted as in ERROR. ``ENABLE = 1`` in any state but IDLE and ENABLED completes with SLVERR. Descriptors that were not dispatched stay in the SQ through an abort and are dispatched after the next enable. A write to ``SQ_BASE_*``, ``CQ_BASE_*`` or ``RING_SIZE`` is accepted only in IDLE, completes with SLVERR in any other state, and when accepted clears ``SQ_HEAD``, ``SQ_TAIL``, ``CQ_HEAD``, ``CQ_TAIL`` and ``DROPPED`` and sets ``PHASE`` to 1. A ``RING_SIZE`` field outside 1 to 8 completes with SLVERR. ``SQ_TAIL`` and ``CQ_HEAD`` may be written in any state.

Dispatch
~~~~~~~~

The block dispatches from the lowest-numbered ENABLED queue whose SQ is not empty and whose CQ has a free slot after counting that queue's jobs in flight (``CQ size - 1 - ((CQ_TAIL - CQ_HEAD) mod CQ size) - IN_FLIGHT > 0``). It also needs a free in-flight tag. Up to four jobs are in flight in the whole block. The descriptor fetch holds at most three dispatched jobs, so while none of them has moved on to a path, ``IN_FLIGHT`` stops at three with a tag free.

Completion
~~~~~~~~~~

Jobs complete in dispatch order, so the jobs of one queue complete in submission order. A job completes once its last stage has finished and every one of its AXI transfers has its response. The block then writes a 16-byte completion entry at ``CQ_TAIL``, waits for its write response, and advances ``CQ_TAIL``. ``PHASE`` is the phase bit written into entries, and it inverts each time ``CQ_TAIL`` wraps to zero.

Descriptor
----------

A descriptor is 64 bytes, little-endian, aligned to 64 bytes.

======  =====  =====================  ===================================================================
byte    bits   field                  meaning
======  =====  =====================  ===================================================================
0       8      ``opcode``             0 turbo decode, 1 turbo encode, 2 convolutional decode, 3 convolutional encode,
                                      4 LDPC decode
1       8      ``flags``              [0] combine (HARQ), [2:1] early termination: 0 off, 1 CRC, 2 unchanged decisions
                                      (turbo) or zero syndrome (LDPC), [3] log-MAP mode, [5:4] its table register
                                      (turbo decode)
2       8      ``max_iter``           1 to 8 iterations (turbo and LDPC decode)
4-7     32     ``sw_tag``             returned in the completion entry
8-11    32     ``tb_size``            A, TB payload bits
12-14   24     ``tb_crc_poly``        TB CRC polynomial ``g[L-1:0]``
15      8      ``tb_crc_len``         L_tb, 0 to 24
16      8      ``c``                  code blocks, 1 to 16
17      8      ``c_minus``            blocks of size K-
18      8      ``filler``             F, filler bits at the start of block 0
20-21   16     ``k_plus``             K+
22-23   16     ``k_minus``            K-
24-25   16     ``f1_plus``            QPP f1 for K+
26-27   16     ``f2_plus``            QPP f2 for K+
28-29   16     ``f1_minus``           QPP f1 for K-
30-31   16     ``f2_minus``           QPP f2 for K-
24-31   64     ``ldpc_table_addr``    code-table address, 8-byte aligned (LDPC decode, in place of the four QPP fields)
32-33   16     ``e0``                 E of blocks before ``e_switch``
34-35   16     ``e1``                 E of blocks from ``e_switch`` on
36      8      ``e_switch``           index of the first block that uses ``e1``
37      8      ``rv``                 redundancy version, 0 to 3
38      8      ``cols``               channel-interleaver columns, 1 to 32
40-47   64     ``input_addr``         LLR bytes (decode) or TB payload (encode)
48-55   64     ``output_addr``        hard bits (decode) or coded bits (encode)
56-63   64     ``harq_addr``          HARQ buffer (turbo and LDPC decode)
======  =====  =====================  ===================================================================

Bytes 3, 19 and 39 and ``flags[7:6]`` are reserved and ignored. Every opcode but turbo decode ignores ``flags[5:3]``, and no value of these bits fails a descriptor. An LDPC decode job does not read ``k_plus`` and ``k_minus``. The checks that a descriptor must pass are in the specification.

LDPC code table
---------------

An LDPC decode job names its code in a table in system memory, at the 8-byte aligned address of bytes 24 to 31 of its descriptor. The table is little-endian and holds a 16-byte header followed by one 16-bit entry per circulant:

==========  =====  ==================  ==================================================================
byte        bits   field               meaning
==========  =====  ==================  ==================================================================
0           8      ``z``               circulant size Z
1           8      ``nb``              block columns
2           8      ``mb``              block rows
3           8      ``circulants``      entries in the table
4-7         32     reserved            ignored
8+2i        16     ``k0[i]``           circular-buffer start of redundancy version i (i = 0 to 3)
16+2j       16     entry ``j``         circulant ``j`` (``j < circulants``), fields below
==========  =====  ==================  ==================================================================

======  ==========  ==========================================================
bits    field       meaning
======  ==========  ==========================================================
6:0     ``shift``   cyclic shift of the identity
7                   reserved, ignored
12:8    ``column``  block column
14:13               reserved, ignored
15      ``last``    last circulant of its block row
======  ==========  ==========================================================

The entries are in processing order, block row after block row, and a block row ends at an entry with ``last`` set. The specification defines the code that a table describes and the order in which its block rows and circulants are processed. A table takes at most 208 bytes.

Reading and checking
~~~~~~~~~~~~~~~~~~~~

The descriptor fetch reads the table of a job after its descriptor and before any other transfer of the job. It reads the header first, then exactly the beats that hold the ``2 circulants`` bytes of entries, in bursts of at most 16 beats, and never a beat past the last entry. A descriptor that fails its own checks, including a table address that is not a multiple of 8, completes with DESC_ERROR and its table is not read. A header that fails a check completes the job before the entries are read.

The table must pass these checks, and a job whose table fails one completes with DESC_ERROR and moves no data:

* ``z``, ``nb``, ``mb``, ``nb - mb`` and ``circulants`` are within the limits of the specification's LDPC codes;
* every entry has ``column < nb`` and ``shift < z``;
* exactly ``mb`` entries have ``last`` set, and the last entry is one of them;
* every block row has 2 to 20 entries and no block column twice;
* every block column from 0 to ``nb - 1`` appears in at least one block row;
* every ``k0[i]`` is below ``N = nb z``, for all four redundancy versions.

The segmentation checks of the descriptor use ``kb z`` from the header, with ``kb = nb - mb``. A response of SLVERR or DECERR on a header or entry read completes the job with BUS_ERROR. It is recorded like a descriptor-fetch error (``ERR_INFO`` kind 1), and the completion entry carries a zero ``sw_tag``.

A job reads its table once and decodes with the copy that it read. A write to the table's memory between submission and completion may or may not be seen, and the job then decodes with the table as read, or completes with DESC_ERROR if that fails a check. Software may change or reuse the memory once the job has completed. Any number of jobs may name the same table.

Table buffers
~~~~~~~~~~~~~

The block holds the tables of at most two LDPC jobs at a time. A job takes a table buffer after its header has passed the checks and before its entries are read. It gives the buffer back when its last code block has been decoded, or when it completes or is dropped for any reason (a check failed, a bus error, an abort), whichever comes first. While both buffers are held, the descriptor fetch waits after the next LDPC job's header, and the descriptors of every queue behind that job wait with it. Each held buffer is given back without software action, because the jobs that hold it are already past the fetch, so the wait always ends.

Completion entry
----------------

======  =====  =====================  ===================================================================
byte    bits   field                  meaning
======  =====  =====================  ===================================================================
0-3     32     ``sw_tag``             from the descriptor
4-5     16     ``sq_index``           SQ index of the descriptor
6       8      ``status``             0 OK, 1 CRC_FAIL, 2 DESC_ERROR, 3 BUS_ERROR, 4 ABORTED
7       8      ``flags``              [0] phase, [1] TB CRC checked, [2] TB CRC passed
8-9     16     ``half_iters``         half-iterations used (turbo) or iterations used (LDPC), summed over the code blocks
10      8      ``cb_crc_fail``        code blocks whose CRC24B failed
11      8      ``cb_count``           code blocks processed
12-15   32     reserved               zero
======  =====  =====================  ===================================================================

A job aborted before its descriptor is read still has it read, so its ABORTED entry carries its ``sw_tag``. For ABORTED and for a BUS_ERROR of a job whose descriptor was read, ``cb_count`` and ``half_iters`` count only the code blocks that had passed the points below before the job was dropped, so they depend on timing. A decoded block counts, with its half-iterations, when its decoder hands it to the decode output, and a block still in its decoder or waiting for the decode output does not. An encoded block counts once rate matching has placed the last of its E bits in the transmit path's output memory, whether or not those bits have reached system memory. The drop is the abort or the bus error as each path sees it, a few cycles after the port event and not at a cycle that software can observe. For DESC_ERROR and for a BUS_ERROR of the descriptor or code-table read only ``sw_tag`` (zero for a BUS_ERROR), ``sq_index``, ``status`` and the phase are meaningful, and the other fields are zero. In ABORTED entries, and in BUS_ERROR entries other than those of a descriptor or code-table read, ``cb_crc_fail`` and ``flags[2:1]`` are undefined. The ``half_iters`` of an LDPC job counts full iterations, one to ``max_iter`` per code block, and ``STAT_HALF_ITERS`` adds it like a turbo job's half-iterations.

Errors
------

A bus error on a job's transfer completes that job with BUS_ERROR, and its queue's ``ERR_ADDR`` and ``ERR_INFO`` registers record the failing burst address, and the queue's ``Q_ERROR`` interrupt bit is set. The block stops issuing new bursts for the job, completes every burst already issued, and drops the job's remaining work. Data written by the job before the error stays in memory, and the HARQ region of a decode job is then undefined. A bus error on a completion write puts the queue in ERROR, because that completion cannot be delivered.

Q-channel
---------

``qreqn_i`` passes through a two-flop synchronizer. The controller follows the AMBA Q-channel handshake:

==========  ===========  ==============  ===========  ==============================================
state       ``qreqn_i``  ``qacceptn_o``  ``qdeny_o``  register port
==========  ===========  ==============  ===========  ==============================================
RUN         1            1               0            open
REQUEST     0            1               0            closed, accepted transfers finish
STOPPED     0            0               0            closed
EXIT        1            0               0            closed
DENIED      0            1               1            open
CONTINUE    1            1               1            open
==========  ===========  ==============  ===========  ==============================================

When the synchronized ``qreqn_i`` is seen low in RUN, the register port closes. From the fourth clock edge that samples ``qreqn_i`` low it accepts no new address and no new write data, only the other half of a write whose address or data it already holds. Every transfer already accepted takes effect and returns its response. Once the port holds no transfer and no response, the controller decides in the next cycle. It accepts (``qacceptn_o`` falls) only when no job is in flight, no AXI transaction is outstanding, no ENABLED queue has an undispatched descriptor (even one that waits for a CQ slot), and no coalescing timer is running. Otherwise it denies (``qdeny_o`` rises) and the register port opens again. Work counts when it is present in the cycle before the answer or the cycle before that, so work that moves from one kind to another with a cycle between still denies. A doorbell accepted in the cycle that the request is seen therefore leaves a descriptor pending and the request is denied. With the register port's manager taking every response in the cycle it is offered and presenting the address and data of a write no more than one cycle apart, ``qacceptn_o`` or ``qdeny_o`` answers within 8 cycles of ``qreqn_i`` falling. A request withdrawn before the answer, which the protocol does not allow, is denied when the withdrawal reaches the controller, through the two-flop synchronizer, before it decides. A withdrawal that arrives later cannot change the answer, so the request may then be accepted, and the channel returns to RUN through the normal exit.

In STOPPED every unit clock is gated and the register port accepts nothing. When the synchronized ``qreqn_i`` rises, ``qacceptn_o`` rises in the next cycle and the port opens in that same cycle, so an access presented in the first cycle after the exit is accepted. From DENIED, ``qdeny_o`` falls in the cycle after the synchronized ``qreqn_i`` rises.

``qactive_o`` is the OR of the register port's ``awvalid``, ``wvalid`` and ``arvalid``, taken from the port with no clock in between, and of registered busy flags (a job in flight, an undispatched descriptor in an ENABLED queue, a coalescing timer running, any unit busy). A waiting register access therefore raises ``qactive_o`` while the clock is stopped, and the access completes once the clock runs again and the channel has left STOPPED.

``qacceptn_o`` leaves reset high and ``qdeny_o`` low, so ``qreqn_i`` must be high when ``rst_ni`` is released (the Q-channel's RUN reset state).

Each unit (register bank, scheduler, statistics, descriptor fetch, DMA read engine, DMA write engine, loader, turbo decoder, Viterbi decoder, LDPC decoder, decode output, transmit path, LLR buffer) runs on its own gated clock, enabled by a request from upstream or by its own busy flag, and every SRAM macro has its memory enable low in every cycle without an access. None of this changes what is seen at the ports.

Interrupts
----------

Each queue counts the completion entries written since its ``CQ_DONE`` bit was last set by the block. The bit is set when the count reaches ``COAL_COUNT``, when ``COAL_TIMER`` ticks have passed since the first counted entry, or by an entry that leaves the CQ full, that is an entry after which ``CQ_TAIL + 1`` equals ``CQ_HEAD`` modulo the CQ size. Every set of ``CQ_DONE`` by the block, that of an error entry included, resets the count and stops the timer, and a set by an entry takes effect at the clock edge at which the entry advances ``CQ_TAIL``. A driver clears ``CQ_DONE`` before it reads the CQ, because a clear after the read can remove the set of an entry written in between. A write to the ring registers changes neither the count nor the timer. The count is compared with ``COAL_COUNT`` as each entry is written, so a ``COAL_COUNT`` written at or below the count sets the bit with the next entry unless the timer sets it first. A completion with status DESC_ERROR or BUS_ERROR sets ``CQ_DONE`` and ``Q_ERROR`` at once, and a queue entering ERROR sets ``Q_ERROR``. A failed completion write sets ``Q_ERROR`` in any state. For a bus error on a job's transfer, ``Q_ERROR`` is set at the clock edge after the failing response (for a read, the last beat of the failing burst), before the job's completion entry is written.

Requests that meet
------------------

=============================================================  ===============================================================
case                                                           outcome
=============================================================  ===============================================================
doorbell write in the cycle of a dispatch from that queue      the dispatch uses the old tail, the new tail counts from the next cycle
``CQ_HEAD`` write in the cycle of a dispatch credit check      the check uses the old head
``CQ_HEAD`` write at the edge of an entry's ``CQ_TAIL`` move   the full check for ``CQ_DONE`` uses the old head
two queues ready in one cycle                                  the lower-numbered queue is dispatched
ring register write outside IDLE                               SLVERR, no change
hardware set and software clear of an ``IRQ_STATUS`` bit       the bit stays set
read and write accepted in one cycle                           the read returns the value from before the write
abort and the completion of one of the queue's jobs            a job whose completion entry the block has started by the edge at which the abort's ``s_axil_bvalid_o`` rises completes with its own status, and the entry's ``m_axi_awvalid_o`` rises at most four cycles after that edge, or later while other write bursts of the block wait. Every later job completes ABORTED
bus error and abort of the same job                            BUS_ERROR
two completion-ready jobs                                      dispatch order
statistics write or clear and an update in one cycle           written value (zero for a clear) plus the update, saturated
doorbell accepted in the cycle the Q-channel request is seen   the descriptor counts as pending work and the request is denied
``LOGMAP`` write and the read of a descriptor that selects it  the job has the new table if the write's ``s_axil_bvalid_o`` was first high in the copy cycle or earlier (see `Log-MAP correction tables`_)
``qreqn_i`` falls with a HARQ write-back burst outstanding      denied, the burst finishes normally
HARQ gather of a combine job and an earlier write-back         the gather starts after every HARQ write-back burst of every earlier job, in any queue, has its write response, so it reads the written values
third LDPC job while two jobs hold table buffers               the fetch reads its header and waits before its entries until a buffer is given back, and every later descriptor waits behind it (see `Table buffers`_)
write to a code table that a queued job names                  the job uses the table as read, with or without the write, and completes DESC_ERROR if that fails a check
two jobs that name the same code table                         each reads and keeps its own copy
=============================================================  ===============================================================
