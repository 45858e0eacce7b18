# qae_hash unit testbench failures

Cases in which qae_hash and the testbench model disagree, each with the test
that shows it. None is open.

## Capacity counted per row instead of per stripe (resolved)

The model first charged one entry per build row, while the unit allocates
whole stripes of one, two and then four entries. The specification now states
the stripe rule ("Table capacity"), the model follows it, and
`hash_v_boundary_room` uses capacity 7 so that a row of A still fits in the
room left in its stripe after the table's last entry is taken.
