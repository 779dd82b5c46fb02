Known issues
============

Each line is a feature not yet built, a target not yet met or measured, or a weakness we found. No test fails at present. A failing test would stay in its ``tests.txt`` and be listed in ``dv/known_failures.txt`` as well, so that it runs and reports without failing CI.

Features not built
------------------

* The power controller is not built. Every Q-channel request is denied, so the clock is never stopped under the block, and the accept path with its register-port close (the first review's Q-channel race) and the clock-free QACTIVE wake-up with a stopped clock (the second review's last case) are untested.
* Units have no clock gates of their own yet. The RAM wrappers already hold every SRAM macro's memory enable low in each cycle without an access.
* Per-queue statistics are not built. Offsets 0x40 to 0x7F of each queue read zero.

Targets not measured
--------------------

* The idle-power figure (idle under 5 % of busy) is not measured, because it needs the power controller.
* ``make synth`` of the whole top, ``make pnr`` and the gate-level check from X have not been run. Only ``kfec_turbo_dec`` has been synthesized and timed.
* Coverage and formal targets are not in CI yet. They join once every unit, the power controller included, runs at the top level.

Weaknesses
----------

* The loader has one write port and one read port into the LLR input buffer, so the clear, the HARQ gather and the write-back each take 2K + 12 cycles. A K = 6,144 block takes about 43,100 cycles to load, inside the 49,890-cycle decode but with less margin than planned. With CRC early termination at high SNR the loader, not the decoder, sets the throughput.
* The turbo decoder and the Viterbi decoder take turns on the LLR buffer, so a turbo block and a convolutional block never decode at the same time.
* The transmit path takes one job at a time, and the encoding of block r + 1 waits for the rate matching of block r. No transmit throughput is specified.
* Mutant ``tx-03`` survives and is waived. The flag it changes only gates the encoders' ready, which both encoders ignore while a job is dropped, and the drop lasts until the flag is clear again. eqy finds no proof, because it starts unmatched flops at arbitrary values. An SBY proof at reduced sizes (``dv/mutants/eqy/tx-03.sby``) shows that the changed flag never differs from the real one while a block waits for an encoder outside a drop, which is the invariant the argument rests on.
* Hold slack at the fast corner after synthesis is -0.26 ns on SRAM macro inputs, before clock-tree synthesis. It is expected to close in layout, which has not been run.
