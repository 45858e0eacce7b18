# Top-level test failures

Cases in which the design and the specification disagreed, each with the test
that showed it and how it was settled. None is open.

## join_cap (resolved in the specification)

The table was first specified as taking one entry per build row, while qae_hash
allocates a key entry and then whole duplicate stripes of one, two and four
entries. "Table capacity" now states the stripe rule, and the reference model,
both oracles and the hand-worked cases follow it.

## join_inner (resolved in the specification)

With the payload column equal to a key column, the engine reads that column's
page stream twice, once per use. The completion record section now defines
``bytes_read`` over column uses, and the reference model counts it that way.

## sys_abort_s21 (resolved in the design)

qae_pagedec withdrew a pending read request when the flush started, one cycle
before qae_axi saw the abort, and the assertion RdReqHeld of qae_axi fired.
qae_cmd now pulses the abort in the cycle the flush starts, and the qae_axi
handshake assertions allow a request to be withdrawn in the abort cycle.
