Kupang-FEC specification
========================

Kupang-FEC decodes and encodes whole transport blocks (TB) taken from descriptor rings in system memory. Every bit-level rule of the block is fixed here. What software sees at the ports and registers is in the interface specification. A reference model written from these two documents must match the design bit for bit.

Where this document and the 3GPP turbo-coding conventions differ, this document wins. Two differences are deliberate. Every CRC register starts at all ones, so that an all-zero block never passes its check. The circular-buffer start of redundancy version 0 is the first systematic column, so that a block sent at rate close to one can be decoded.

Bits and soft values
--------------------

We number the bits of a byte string LSB-first: bit ``i`` of a string is bit ``i mod 8`` of byte ``floor(i/8)``. TB payloads in memory, hard-decision output and coded output all use this order. A byte string written by the block always covers whole bytes, and its unused high bits in the last byte are zero.

A soft value (LLR) is ``log(P(c=0)/P(c=1))``, so a positive LLR favours 0. LLRs in memory are one signed byte each. The block reads a byte as a signed 8-bit value and saturates it to the 6-bit range [-32, +31]. All soft arithmetic below is exact integer arithmetic followed by the saturation that is stated. ``sat(x, lo, hi)`` clamps ``x`` to ``[lo, hi]``.

CRC
---

A CRC of length ``L`` (1 to 24) has the generator ``g(D) = D^L + g[L-1] D^(L-1) + ... + g[0]``. The polynomial field holds ``g[L-1:0]``, so CRC24B (``D^24 + D^23 + D^6 + D^5 + D + 1``) is ``0x800063``, CRC24A is ``0x864CFB`` and CRC16 (``D^16 + D^12 + D^5 + 1``) is ``0x1021``. A length of zero means no CRC.

The register ``r[L-1:0]`` starts at all ones. For each message bit ``b``, in order::

    fb = b xor r[L-1]
    r  = (r << 1) mod 2^L
    if fb: r = r xor g

The parity bits appended after the message are ``r[L-1], r[L-2], ..., r[0]``, in that order. A received string passes when the register is zero after the message and its ``L`` parity bits. Filler bits are never fed to a CRC.

Segmentation
------------

Software computes the segmentation and writes it into the descriptor. The TB has ``A`` payload bits ``a[0..A-1]``. The TB CRC of length ``L_tb`` with the job's polynomial is computed over them and appended, giving ``B = A + L_tb`` bits ``b``.

There are ``C`` code blocks (1 to 16). The first ``C-`` blocks have size ``K-`` and the remaining ``C+ = C - C-`` have size ``K+``. An LDPC decode job has ``C- = 0`` and takes ``K+ = kb Z`` from its code table (see `LDPC decoder`_). ``L_cb`` is 24 when ``C > 1`` and 0 otherwise. Block 0 begins with ``F`` filler bits. Block ``r`` then takes the next ``K_r - L_cb - (F if r = 0)`` bits of ``b`` and, when ``C > 1``, appends the CRC24B parity of exactly those bits. The descriptor check guarantees that the sizes add up (see `Descriptor validation`_).

A filler bit has value 0 in the encoder. It is NULL for rate matching in streams 0 and 1 (see below).

Turbo encoder
-------------

Each constituent encoder is the 8-state recursive systematic code with feedback ``1 + D^2 + D^3`` and parity ``1 + D + D^3``. Its state is three bits ``(s1, s2, s3)``, ``s1`` newest, numbered ``s = 4 s1 + 2 s2 + s3``, and it starts at 0. For an input bit ``u``::

    a  = u xor s2 xor s3
    p  = a xor s1 xor s3
    (s1, s2, s3) <- (a, s1, s2)

Encoder 1 takes ``c[0..K-1]`` and gives ``x[k] = c[k]`` and ``z[k]``. Encoder 2 takes ``c'[k] = c[pi(k)]`` and gives ``z'[k]``. The QPP interleaver is ``pi(k) = (f1 k + f2 k^2) mod K``, computed by the recursion ``pi(0) = 0``, ``g(0) = (f1 + f2) mod K``, ``pi(k+1) = (pi(k) + g(k)) mod K``, ``g(k+1) = (g(k) + 2 f2) mod K``.

Each encoder is terminated by three tail steps with input ``u = s2 xor s3`` (so ``a = 0``), giving ``x[K+i]``, ``z[K+i]`` (encoder 1) and ``x'[K+i]``, ``z'[K+i]`` (encoder 2) for ``i = 0, 1, 2``. The three output streams have ``D = K + 4`` bits::

    d0[k] = x[k],  d1[k] = z[k],  d2[k] = z'[k]      for k < K
    d0[K..K+3] = x[K],  z[K+1],  x'[K],  z'[K+1]
    d1[K..K+3] = z[K],  x[K+2],  z'[K],  x'[K+2]
    d2[K..K+3] = x[K+1], z[K+2], x'[K+1], z'[K+2]

For ``k < F``, ``d0[k]`` and ``d1[k]`` are NULL. ``d2[k]`` is never NULL.

Convolutional encoder
---------------------

The tail-biting code has constraint length 7 and generators ``G0 = 133``, ``G1 = 171``, ``G2 = 165`` (octal). Bit ``j`` of a generator, counted from its most significant of seven bits, multiplies ``c[k-j]``::

    d_i[k] = xor over j = 0..6 of G_i[6-j] * c[(k - j) mod K]

so the shift register starts holding the last six bits of the block and ends in the same state. The three streams have ``D = K`` bits each.

Rate matching
-------------

Sub-block interleaver
~~~~~~~~~~~~~~~~~~~~~~

Each stream of ``D`` bits is written row by row into a matrix of 32 columns and ``R = ceil(D/32)`` rows, after ``N_D = 32 R - D`` dummy (NULL) bits at the start: ``y[i] = NULL`` for ``i < N_D`` and ``y[N_D + k] = d[k]``. The columns are permuted and read out column by column, giving ``v[i] = y[perm(i)]`` for ``i < K_pi = 32 R``. With ``col(i) = floor(i/R)`` and ``row(i) = i mod R``:

* turbo streams 0 and 1: ``perm(i) = P_TC[col(i)] + 32 row(i)``;
* turbo stream 2: ``perm(i) = (P_TC[col(i)] + 32 row(i) + 1) mod K_pi``;
* convolutional streams 0, 1 and 2: ``perm(i) = P_CC[col(i)] + 32 row(i)``.

::

    P_TC = 0 16 8 24 4 20 12 28 2 18 10 26 6 22 14 30 1 17 9 25 5 21 13 29 3 19 11 27 7 23 15 31
    P_CC = 1 17 9 25 5 21 13 29 3 19 11 27 7 23 15 31 0 16 8 24 4 20 12 28 2 18 10 26 6 22 14 30

Circular buffer and bit selection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The circular buffer has ``K_w = 3 K_pi`` positions. For turbo, ``w[i] = v0[i]`` for ``i < K_pi``, ``w[K_pi + 2i] = v1[i]`` and ``w[K_pi + 2i + 1] = v2[i]``. For convolutional, ``w`` is ``v0``, then ``v1``, then ``v2``.

The start is ``k0 = 24 R rv`` for turbo (redundancy version ``rv`` 0 to 3) and 0 for convolutional. Bit selection takes ``E`` bits::

    j = 0
    for e in 0..E-1:
        while w[(k0 + j) mod K_w] is NULL: j = j + 1
        out[e] = w[(k0 + j) mod K_w];  j = j + 1

When ``E`` is larger than the number of non-NULL positions, the walk wraps and repeats bits.

Block ``r`` uses ``E_r = e0`` when ``r < e_switch`` and ``E_r = e1`` otherwise.

Channel interleaver
~~~~~~~~~~~~~~~~~~~

The ``E`` selected bits are written row by row into ``cols`` columns and read column by column. With ``R0 = floor(E/cols)`` and ``Rm = E mod cols``, bit ``e = r cols + c`` goes to channel position::

    n(e) = c R0 + min(c, Rm) + r

The encoder output of block ``r`` is ``f[n(e)] = out[e]``. The coded output of a job is the ``f`` bits of block 0, then block 1, and so on with no padding, ``sum(E_r)`` bits written LSB-first from the output address.

Rate recovery and HARQ combining
--------------------------------

The input of a decode job holds one LLR byte per channel position, block after block: the LLR of ``f[n]`` of block ``r`` is the byte at ``input_addr + sum(E_r' for r' < r) + n``.

Each code block is recovered into a soft buffer in decoder order: ``Ls[k]``, ``Lp1[k]``, ``Lp2[k]`` for ``k < K`` and twelve tail values ``T[0..11]``, where ``T[0..3]`` belong to ``d0[K..K+3]``, ``T[4..7]`` to ``d1[K..K+3]`` and ``T[8..11]`` to ``d2[K..K+3]``. A convolutional block uses ``Ls``, ``Lp1``, ``Lp2`` for ``d0``, ``d1``, ``d2`` and has no tail.

1. The buffer starts at zero for new data. For a combine job it starts from the job's HARQ region (turbo and LDPC decode), each byte read as signed 8-bit and saturated to [-32, +31].
2. Filler positions ``k < F`` of block 0 are then forced to ``Ls = +31`` and ``Lp1 = 0`` (a known zero).
3. For ``e = 0 .. E-1`` in order, the selected circular-buffer position is mapped back to its stream and ``d`` index, and the LLR ``L`` of channel position ``n(e)`` is added: ``x = sat(x + L, -32, 31)``. A position selected twice is added twice, each time with saturation.

The HARQ region of block ``r`` starts at ``harq_addr + sum(pad8(3 K_r' + 12) for r' < r)``. It holds ``3K + 12`` bytes: ``Ls[k], Lp1[k], Lp2[k]`` for each ``k``, then ``T[0..11]``, each as a sign-extended byte, followed by zero bytes up to a multiple of eight. A turbo or LDPC decode job always writes its combined buffer back to the HARQ region, new data or combine. After an abort or a bus error during write-back, the region is undefined. The soft buffer and HARQ region of an LDPC block are given with its decoder below.

Turbo decoder
-------------

The decoder runs on the trellis above with two engines that split the block in two segments of ``M = K/2`` steps. It is max-log-MAP by default. A turbo decode job whose descriptor sets ``flags[3]`` is decoded in log-MAP mode instead, with the correction table held in the register that ``flags[5:4]`` selects (see the interface specification). The table is copied when the descriptor is read, and every code block of the job uses that copy. Both bits are ignored by the other opcodes.

Half-iterations
~~~~~~~~~~~~~~~

Half-iteration ``h = 1, 2, ..., 2 max_iter`` decodes constituent code 1 (natural order) when ``h`` is odd and code 2 (interleaved order) when ``h`` is even. One extrinsic array ``Le[0..K-1]`` is kept in natural order, and is taken as zero during ``h = 1``. In step ``j`` (``0 <= j < K``) a half-iteration uses:

========================  ======================  ======================
value                     code 1 (odd h)          code 2 (even h)
========================  ======================  ======================
systematic ``Ls``         ``Ls[j]``               ``Ls[pi(j)]``
a-priori ``La``           ``Le[j]``               ``Le[pi(j)]``
parity ``Lp``             ``Lp1[j]``              ``Lp2[j]``
extrinsic written to      ``Le[j]``               ``Le[pi(j)]``
decision written to       ``d[j]``                ``d[pi(j)]``
========================  ======================  ======================

Branch metric
~~~~~~~~~~~~~

``Lsa = sat(Ls + La, -L, +L)``, with ``L = 95`` in max-log mode and ``L = 88`` in log-MAP mode. The limits keep every compared pair of metrics less than 512 apart (see `Metric width`_). The branch metric of a transition with input ``u`` and parity ``p`` is::

    gamma(u, p) = (u == 0 ? Lsa : 0) + (p == 0 ? Lp : 0)

Max-star
~~~~~~~~

Every maximum of the recursions and of the output is taken by ``max*``::

    max*(x, y) = max(x, y) + corr[min(|x - y| >> S, 7)]  (log-MAP mode)
    max*(x, y) = max(x, y)                                (max-log mode)

``corr[0..7]`` are the eight 3-bit entries of the job's correction table (fields ``T[0..7]`` of its register, renamed here because ``T`` names the tail values) and ``S`` (0 to 3) its index shift. ``x - y`` is the exact difference, which for two state metrics is their 10-bit modulo difference, exact by `Metric width`_. ``max*`` is symmetric and ``max*(x + b, y + b) = max*(x, y) + b``. With a quantized table it is not associative, so every maximum over more than two values below is taken in the order given.

Recursions
~~~~~~~~~~

``alpha[t+1](s') = max* of alpha[t](s) + gamma(u, p(s, u)) over the two (s, u) with next(s, u) = s'``

``beta[t](s) = max*(beta[t+1](next(s, 0)) + gamma(0, p(s, 0)), beta[t+1](next(s, 1)) + gamma(1, p(s, 1)))``

These radix-2 steps define the result. An engine that takes two steps at once must give exactly the metrics of two radix-2 steps. Because a branch metric added to both arguments passes through ``max*``, taking first the two paths through each intermediate state and then the two winners gives that result, in both modes.

State metrics are 10-bit two's-complement values that wrap modulo 1024. Two metrics are compared by the sign of their 10-bit difference. The bound below makes every comparison exact, so a reference model may use unbounded integers.

Two fixed vectors are used: the known-state vector ``KNOWN`` is 0 for state 0 and -128 for the other states, and ``EQUAL`` is 0 everywhere.

Output and scaling
~~~~~~~~~~~~~~~~~~

At step ``t`` the engine forms, with metrics taken relative to their own state 0 (``a(s) = alpha[t](s) - alpha[t](0)``, ``b(s) = beta[t+1](s) - beta[t+1](0)``, exact integers)::

    v_u(s) = a(s) + (p(s, u) == 0 ? Lp : 0) + b(next(s, u))
    Q(u)   = max*(max*(max*(v_u(0), v_u(1)), max*(v_u(2), v_u(3))),
                  max*(max*(v_u(4), v_u(5)), max*(v_u(6), v_u(7))))
    Lraw   = Q(0) - Q(1)
    Lapp   = Lsa + Lraw
    d      = (Lapp < 0) ? 1 : 0
    Le_new = sat((3 Lraw + 2) >>> 2, -128, +127)     (max-log mode, arithmetic shift, floor)
    Le_new = sat(Lraw, -128, +127)                   (log-MAP mode)

The tree of ``Q(u)`` pairs the states by index. In max-log mode it equals the plain maximum over the eight states.

Segments and windows
~~~~~~~~~~~~~~~~~~~~

Engine ``e`` (0 or 1) runs steps ``j = e M + t`` for ``t = 0 .. M-1``. Its segment is cut into ``Nw = ceil(M/32)`` windows, window ``w`` covering ``t`` from ``32 w`` to ``min(32 w + 32, M) - 1``. The forward recursion runs over the whole segment. The backward recursion of each window starts from its own initial vector at the window end:

=============================  ================================================================
start vector                   value
=============================  ================================================================
alpha of engine 0, t = 0       ``KNOWN``
alpha of engine 1, t = 0       ``NII_A(code)``: engine 0's ``alpha[M]`` of the previous half-iteration of the same code
beta, last window, engine 1    the tail vector of the code (below)
beta, last window, engine 0    ``NII_S(code)``: engine 1's ``beta[0]`` of the previous half-iteration of the same code
beta, window w not last        ``NII_W(code, e, w)``: the same engine's beta at ``t = 32(w+1)`` (start of window w+1) of the previous half-iteration of the same code
=============================  ================================================================

An NII vector that has not been stored since the code block started (half-iterations 1 and 2) is ``EQUAL``. A stored NII vector is ``v(s) = sat(x(s) - x(0), -64, +64)`` of the metric vector ``x`` it was taken from.

The tail vector of code 1 uses the tail pairs ``(x, z)`` of steps ``i = 0, 1, 2``: ``(T[0], T[4])``, ``(T[8], T[1])``, ``(T[5], T[9])``. Code 2 uses ``(T[2], T[6])``, ``(T[10], T[3])``, ``(T[7], T[11])``. Starting from ``beta[K+3] = KNOWN``, for ``i = 2, 1, 0``: ``beta[K+i](s) = beta[K+i+1](next_tail(s)) + gamma(u_tail(s), p_tail(s))`` with ``Lsa = x`` and ``Lp = z``, where the tail transition is the one with ``a = 0``. The result ``beta[K]`` is the start vector of engine 1's last window. It is the same in both modes, since each state has exactly one tail transition and no maximum is taken.

Metric width
~~~~~~~~~~~~

With ``|Lsa| <= L`` and ``|Lp| <= 32`` the spread of the four branch metrics of one step is at most ``G = L + 32``, which is 127 in max-log mode and 120 in log-MAP mode. Each ``max*`` adds a correction of at most ``c = 7`` (the largest 3-bit entry), and ``c = 0`` in max-log mode. A metric is therefore at least the largest of its path sums over the last ``n`` steps and at most that plus ``n c``. Every state is reached from every state in exactly three steps, so three steps after any start the metrics of one step lie within ``3G + 3c = 381`` of each other in both modes. The two candidates compared by an add-compare-select then lie within ``4G + 3c``, which is 508 in max-log mode and 501 in log-MAP mode. Before the third step the spread is at most the start spread plus ``G + c`` per step, and ``KNOWN`` (128) and a stored NII vector (at most 128) give at most ``128 + 3G + 3c = 509``. Over both cases a compared pair lies within ``3G + 3c + max(G, 128) = 509``.

The tail vector is not covered by that start term. Its entries are sums of subsets of the six tail LLRs of the code, and its spread reaches 160 (code 1 tail pairs (-32, -32), (31, -32), (-32, -32), for example), so the argument above would allow ``160 + 3G + 3c``, beyond 512. We therefore computed the exact largest distance between the two candidates of every compare in the first three steps of a backward recursion that starts from the tail vector. The maximum is taken over every tail LLR in [-32, +31], every ``Lsa`` within the mode's limit and every ``Lp`` in [-32, +31], by branch and bound on the piecewise-linear candidate differences, with bounds that are sound on every box and exact on a single point. For log-MAP mode every ``max*`` may add any correction from 0 to 7 on its own, which covers every table. A table of equal entries adds the same amount to both candidates and compares exactly as max-log mode at ``L = 88``.

==============================================  ======  ======  ======
largest compared distance from the tail vector  step 1  step 2  step 3
==============================================  ======  ======  ======
max-log mode                                    255     255     318
log-MAP mode, any table                         248     255     318
log-MAP mode, a table of equal entries          248     248     304
==============================================  ======  ======  ======

The worst compare of max-log mode is at the third step, with the tail pairs of the example above and ``Lsa = 95``, ``Lp = -32`` at every step. With those tail pairs and ``|Lsa|`` at its limit, the largest distance is 318 in max-log mode, 304 in log-MAP mode with a table of equal entries and at most 318 with any table. The tail vector spans at most 160, and the vectors after the first and second steps at most 191 and 222. From the fourth step on, the general bound holds. Every comparison is therefore between values less than 512 apart in both modes, which a 10-bit modulo difference resolves exactly, and the tail vector needs no saturation. The design asserts that every metric vector, taken relative to its state 0, spans at most 384. The figures come from ``dv/perf/metric_bound.py``, which ``make test TB=ref TEST=ref_metric_bound`` runs and which fails if any compare reaches 512.

Correction table
~~~~~~~~~~~~~~~~

The four table registers reset to ``S = 1`` and ``corr = {3, 2, 1, 1, 0, 0, 0, 0}`` (register value ``0x0100_0253``), the table for the LLR scale of the fixed-point figures. The channel model of those figures writes ``round(4 * 2y / sigma^2)``, four times the true LLR, so a metric difference ``d`` calls for the correction ``4 ln(1 + exp(-d/4))``. Entry ``i`` covers the differences ``2^S i`` to ``2^S (i + 1) - 1`` and holds the correction at their centre, rounded to the nearest integer::

    corr[i] = round(4 ln(1 + exp(-(2^S i + (2^S - 1)/2) / 4)))

``S`` is the smallest shift for which ``corr[7]`` rounds to zero, so that the table covers the whole correction (``S = 0`` leaves ``corr[7] = 1``). Software may write any other table, for another LLR scale for example. A table of zeros decodes as max-log mode with the ``Lsa`` limit and extrinsic of log-MAP mode.

Early termination
~~~~~~~~~~~~~~~~~

The decisions ``d`` of half-iteration ``h`` form hard-decision copy ``h``. The mode comes from the descriptor:

* off: exactly ``2 max_iter`` half-iterations; the output is copy ``2 max_iter``;
* CRC: after half-iteration ``h`` the selected CRC (CRC24B of the block when ``C > 1``, the 24-bit TB CRC when ``C = 1``) is computed over ``d[F .. K-1]`` in natural order. The first passing copy is the output, the decoder stops, and the half-iterations used are ``h``. If none passes, the output is copy ``2 max_iter``;
* unchanged decisions: at the end of every even ``h = 2i`` with ``i >= 2``, if ``d`` of copy ``2i`` equals ``d`` of copy ``2i - 2`` at every position, the decoder stops with copy ``2i``. Otherwise it runs to ``2 max_iter``.

Because the CRC of a copy is checked while the next half-iteration runs, that half-iteration is abandoned when the check passes. Only the count and the output copy are visible.

Viterbi decoder
---------------

The decoder of a convolutional block uses 64 states, ``s = sum over i = 1..6 of c[k-i] 2^(6-i)`` (newest bit most significant). The branch metric of output bits ``(o0, o1, o2)`` is ``sum over i of (o_i == 0 ? L_i : 0)`` with ``L_0 = Ls[k]``, ``L_1 = Lp1[k]``, ``L_2 = Lp2[k]``. Path metrics are 11-bit modulo values (branch spread 96, seven-step candidate spread 672 < 1024). The add-compare-select keeps the larger candidate, and on a tie the predecessor whose oldest bit is 0.

* Pass 1 runs ``K`` steps from all-zero metrics.
* Pass 2 continues ``K`` steps from the metrics of pass 1 and stores decisions.
* Pass 3 continues ``min(K, 42)`` steps and stores decisions.

The traceback starts at the state with the largest metric at the end of pass 3 (the lowest index on a tie), runs back through pass 3, and then through pass 2, whose decisions give ``c[0..K-1]`` (the newest bit of the state after step ``k`` is ``c[k]``).

LDPC decoder
------------

An LDPC decode job (opcode 4) decodes a quasi-cyclic LDPC code that software defines per job in a code table in system memory. The table's layout and the checks that it must pass are in the interface specification. TB CRC, segmentation, channel interleaver, CRC checks and output are those of a turbo decode job, with ``K+ = kb Z`` and ``C- = 0``.

Codes
~~~~~

The parity-check matrix has ``mb`` block rows and ``nb`` block columns of ``Z x Z`` circulants, and ``kb = nb - mb``. Each table entry names a block column ``c`` and a shift ``s`` in its block row ``i``. Check row ``r`` (0 to ``Z - 1``) of block row ``i`` then has a one at codeword position ``c Z + (r + s) mod Z``. Circulants without an entry are zero. Codeword position ``p = c Z + r`` is row ``r`` of block column ``c``.

The code is systematic. The first ``K = kb Z`` positions carry the code block in segmentation order (filler, TB bits, CB CRC), and the codeword has ``N = nb Z`` positions. A code must stay within these limits:

====================================  ======================================================
quantity                              range
====================================  ======================================================
``Z``                                 8 to the lane count, 96 in the delivered configuration
``nb``                                at most 24
``mb``                                4 to 12
``kb``                                1 to 20
circulants in the table               at most 96
circulants in one block row           2 to 20, no block column twice
====================================  ======================================================

So ``K <= 1,920`` and ``N <= 2,304`` in the delivered configuration. The lane count is the ``LDPC_LANES`` parameter of the interface specification. The block does not check that the parity columns form an invertible matrix. A table whose parity part is singular is decoded like any other, and the job completes, as with a QPP pair that is not a permutation.

Rate recovery
~~~~~~~~~~~~~

The circular buffer of an LDPC block is its codeword, ``w[p]`` for ``p < N``, so ``K_w = N``. There is no sub-block interleaver and no dummy bit. The filler positions ``p < F`` of block 0 are NULL and no other position is. Bit selection is the walk of `Circular buffer and bit selection`_ with ``k0`` taken from the table entry of the job's ``rv``, and the channel interleaver is unchanged.

The soft buffer of an LDPC block is ``L[p]`` for ``p < N``, recovered by steps 1 to 3 of `Rate recovery and HARQ combining`_. Step 2 forces the filler positions of block 0 to ``L[p] = +31``. Step 3 adds the LLR of channel position ``n(e)`` to ``L[p]`` of the ``e``-th selected position ``p``, with saturation to [-32, +31]. The HARQ region of block ``r`` starts at ``harq_addr + r pad8(N)`` and holds ``L[0..N-1]`` in codeword order, one sign-extended byte each, followed by zero bytes up to a multiple of eight.

Layered decoding
~~~~~~~~~~~~~~~~

The decoder keeps an APP value ``P[p]`` for every codeword position, an integer in [-127, +127] that starts at ``L[p]``. It also keeps a check message ``R[i][r][k]`` for every edge, that is for check row ``r`` of block row ``i`` and the ``k``-th entry of that block row, an integer in [-31, +31] that starts at 0. ``sat(x)`` below is ``sat(x, -127, 127)``.

An iteration processes the block rows (layers) ``i = 0 .. mb-1`` in table order. Let the entries of block row ``i`` be ``(c_k, s_k)``, ``k = 0 .. d-1``, in table order. For every check row ``r``::

    p_k  = c_k Z + (r + s_k) mod Z
    v_k  = P[p_k]
    Q_k  = sat(v_k - R[i][r][k])
    m_k  = |Q_k|
    min1 = min over k of m_k
    j    = the smallest k with m_k = min1
    min2 = min over k != j of m_k
    S    = xor over k of (Q_k < 0)
    a_k  = scaled(min2) if k = j, otherwise scaled(min1)
    R[i][r][k] = (S xor (Q_k < 0)) ? -a_k : +a_k
    P[p_k]     = sat(Q_k + R[i][r][k])

    scaled(m) = min((3 m + 2) >> 2, 31)

The message subtracted is the one that the same edge got in the previous iteration, or 0 in the first. ``scaled`` is the factor 0.75, rounded half up and saturated to five bits. The check rows of one block row touch disjoint positions, because no block column appears twice in a block row, so their order does not matter. Each block row reads ``P`` as every earlier block row has left it. The result is defined by this sequential order, and hardware that overlaps block rows must give it exactly.

After iteration ``t`` the decision copy ``t`` holds ``d_t[p] = 1`` when ``P[p] < 0``, for ``p < K`` in natural order.

LDPC early termination
~~~~~~~~~~~~~~~~~~~~~~

The mode comes from the descriptor, and every mode stops after ``max_iter`` iterations at the latest:

* off: exactly ``max_iter`` iterations; the output is copy ``max_iter``;
* CRC: after iteration ``t`` the selected CRC (CRC24B of the block when ``C > 1``, the 24-bit TB CRC when ``C = 1``) is computed over ``d_t[F .. K-1]``. The first passing copy is the output and the iterations used are ``t``. If none passes, the output is copy ``max_iter``;
* zero syndrome (the value that selects unchanged decisions for turbo): the decoder stops after iteration ``t`` when, in that iteration, every check row of every block row read an even number of negative ``v_k``, and no write of ``P[p_k]`` changed the sign (``< 0`` or not) of the ``v_k`` that it replaced. The output is copy ``t`` and the iterations used are ``t``.

In the two stopping modes ``max_iter`` iterations are used when no iteration meets the condition. The CRC of copy ``t`` may be checked while iteration ``t + 1`` runs, and that iteration is abandoned when the check passes. Only the count and the output copy are visible.

Decode output
-------------

For each turbo or LDPC code block, the bits ``d[F .. K-1-L_cb]`` of the output copy are the next bits of ``b``. When ``C > 1`` the CRC24B over ``d[F .. K-1]`` is checked and a failure is counted. For a convolutional block, ``d[0..K-1]`` is ``b``. After the last block the TB CRC over ``b`` is checked when ``L_tb > 0``. The payload ``b[0..A-1]`` is written to the output address, ``ceil(A/8)`` bytes. The TB CRC bits are checked, never written.

The job completes with CRC_FAIL when a CB CRC or the TB CRC fails and with OK otherwise. The completion reports whether the TB CRC was checked and passed, the number of CB CRC failures, the number of code blocks and a sum over the code blocks of the half-iterations used by a turbo decode job or of the iterations used by an LDPC decode job (zero for other opcodes).

Descriptor validation
---------------------

A descriptor that fails any check below completes with DESC_ERROR, and the job moves no data. ``K_first`` is ``K-`` when ``C- > 0`` and ``K+`` otherwise.

Every opcode:

* the opcode is 0 to 4, ``A >= 1``, ``L_tb <= 24``, ``1 <= cols <= 32``;
* every ``E`` that a block uses (``e0`` when ``e_switch > 0``, ``e1`` when ``e_switch < C``) is in 1 to ``E_MAX`` (24,576).

Turbo decode and encode:

* ``1 <= C <= 16``, ``C- <= C``, ``F <= 63``, ``rv <= 3``;
* every ``K`` in use (``K+`` when ``C+ > 0``, ``K-`` when ``C- > 0``) is a multiple of 8 from 40 to 6,144, with its ``f1`` odd, ``f2`` even and both below ``K``;
* ``A + L_tb + C L_cb + F = C+ K+ + C- K-``;
* ``C > 1`` only when ``A + L_tb > 6144``;
* ``K_first > F + L_cb``.

Turbo decode only:

* ``1 <= max_iter <= 8`` and the early-termination mode is 0 to 2;
* CRC early termination only when ``C > 1`` or ``L_tb = 24``.

LDPC decode:

* the code-table address is a multiple of 8, and the table passes the checks of the interface specification, which include the limits of `Codes`_;
* ``1 <= C <= 16``, ``C- = 0``, ``F <= 63``, ``rv <= 3``;
* ``A + L_tb + C L_cb + F = C kb Z``;
* ``C > 1`` only when ``A + L_tb > kb Z``;
* ``kb Z > F + L_cb``;
* ``1 <= max_iter <= 8`` and the early-termination mode is 0 to 2;
* CRC early termination only when ``C > 1`` or ``L_tb = 24``.

``K+`` and ``K-`` are not read, and the bytes of the QPP fields hold the table address.

Convolutional decode and encode:

* ``C = 1``, ``C- = 0``, ``F = 0``, ``K+ = A + L_tb`` and ``16 <= K+ <= 512``;
* decode only: no combine.

Fields that an opcode does not use are ignored. Whether ``f1`` and ``f2`` give a permutation is not checked. With a pair that does not, the output is undefined, and the job still completes.

Errors and abort
----------------

A bus error (SLVERR or DECERR) on any transfer of a job makes the job complete with BUS_ERROR. The block stops issuing new bursts for that job, completes every burst already issued, and drops the job's remaining work. A queue abort makes each of its in-flight jobs complete with ABORTED in the same way, once the job's descriptor has been read. BUS_ERROR takes precedence over ABORTED, and both over the job's own result.

Implementation
--------------

The block runs on one clock of 15.6 ns (64 MHz) in IHP SG13G2 with its SRAM macros. A release is synthesized and timed at full size (``make synth``) and passes ``make pnr``, in which the stock OpenROAD flow takes each block from one configuration and one set of constraints to a layout with:

* every net routed and no router DRC violation;
* no negative setup or hold slack at the slow and fast corners, at the stated clock, with separate minimum and maximum delays on every port.

A block of more than 40,000 cells may be laid out at reduced sizes or unit by unit instead of whole, and the README says which. Failing paths are fixed in the RTL, not by relaxing the clock, and every timing exception has a written reason. The synthesized netlist must also pass one top-level test and, started from unknown values in Icarus, leave reset with every control output known (``make gate``).
