## join_cap

Inputs: cases `cap_stripe_fit`, `cap_boundary_pair8`, `cap_exact_fit`, `cap_last_insert` and `cap_last_insert_semi` from `dv/tests/cases`. The smallest is an inner join on one u32 key with `capacity` 8 and build rows A A A B C D E F (rows 0 to 7, keys 0xA 0xA 0xA 0xB 0xC 0xD 0xE 0xF0), probe rows A F X.

Expected: the specification's "Table capacity" section charges one entry per distinct key and one per further row, so eight non-null rows fit in eight entries. `cap_stripe_fit` completes with status 0 and records (0,0) (0,1) (0,2) (1,7). `cap_boundary_pair8` (the same build followed by G H A) ends with `ERR_TABLE_FULL` and detail 8. `cap_exact_fit` (300 rows, duplicate keys, 10% nulls, capacity equal to the non-null rows) completes, and `cap_last_insert` (capacity one short) ends with detail 0x12B, the last non-null row.

Observed: `cap_stripe_fit` ends with `ERR_TABLE_FULL` detail 7, `cap_boundary_pair8` with detail 7, `cap_exact_fit` with detail 0x109, `cap_last_insert` with detail 0x104 and `cap_last_insert_semi` with 0x101. The failures start where a key reaches its third row, so the capacity appears to be charged per allocated stripe (a third row of a key allocates a two-entry stripe) rather than per row. Builds of unique keys and of keys with two rows each are correct (`join_last_insert_full`, `join_every_key_twice_full` pass).

## join_inner

Inputs: case `inner_payload_is_key`, an inner join on one i64 key with format 1 and `payload_en` set, where `payload_col` is the build key column itself (build table of 400 rows and two columns, key and payload both column 1).

Expected: `bytes_read` 7744. The specification's completion record section says the data path reads each column page stream it needs as the lines that cover it, each once, so the shared column counts once.

Observed: `bytes_read` 11200, which is 7744 plus the 3456 bytes of the build key column's stream, so that stream is read twice. Status, records, `rows_in`, `rows_out` and `bytes_written` are correct.

## sys_abort_s21

Inputs: `tb_qae_top +test=sys_abort +seed=21 +verilator+rand+reset+2 +verilator+seed+21`.
The same failure shows with seeds 22, 23, 28 and 30 (abort during the build)
and 29 (abort during the probe). Queue 1 runs an inner join with u64 keys, a
4,000-row build side (random keys below 3,000, 1,024-row pages, exact block
coding) and a 64-row probe side, while queue 6 holds a small job. The memory
model has 200 cycles of latency and 10% ready backpressure. As soon as the
first AR to the build key stream is seen, firmware writes 0x3 (enable, abort)
to queue 1's CTRL.

Expected: the job ends with ERR_ABORTED after its outstanding AXI4
transactions have drained, it gets exactly one completion, queue 1 halts, and
queue 6's job then runs (interface.rst, sections Errors and Abort).

Observed: at about cycle 3,840 the assertion
`tb_qae_top.u_dut.u_axi.u_rd.gen_client_checks[1].RdReqHeld` (qae_axi_rd.sv
line 217) fails and the simulation stops. Read client 1 (qae_pagedec) dropped
or changed a read request that qae_axi had not yet accepted, which happens
when the abort's flush reaches qae_pagedec while a request waits. qae_pagedec
and qae_axi disagree on whether a client may withdraw a pending request on
flush, and one of the two must change.
