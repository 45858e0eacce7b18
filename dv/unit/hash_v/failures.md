# qae_hash unit testbench failures

These are the cases in which qae_hash and the testbench model disagree. The
model is written from the specification (sections "Joins" and "Table
capacity") and the unit conventions of hash_cfg_t, never from the RTL. Each
case names the test in tests.txt, so it can be rerun with the seed the
runner derives from the test name.

## Capacity counts stripe entries instead of rows

The specification says that a distinct key takes one entry and each further
row of the key one more, so r rows fit when r entries are free. The unit
instead charges a key the size of each stripe it opens (1, 1, 2, then 4
entries, cut short at the capacity), so a key with 3, 5, 6 or 7 rows uses
more entries than it has rows, and the table reports full early.

| Test | Inputs | Expected | Observed |
| --- | --- | --- | --- |
| hash_v_boundary_room | capacity 6, full outer, build rows 0 to 8 with keys A A A B C E A A F | boundary at row 6 (`full_row_o` = 6, `build_rows_o` = 6), E (row 5) in the table | `full_row_o` = 5, `build_rows_o` = 5, a probe of E is unmatched and the scan lacks row 5 |
| hash_v_cap_random, job 0 | 883 non-null rows of keys with 1 to 12 rows, capacity 882 | boundary at the last row, 882 rows inserted | boundary 122 rows earlier, 766 rows inserted |

Row numbers count from the first build row of the job. A diagnostic copy of
the model that charges stripes the way the plan lays them out matches the
unit exactly on hash_v_boundary_room, hash_v_cap_random,
hash_v_boundary_pair, hash_v_twice_short, hash_v_null_after_boundary and
hash_v_fill_unique on three seeds each. The commit order, the squash of
younger rows and the null rows around the boundary are therefore right, and
only the capacity rule differs. Either the rule in the specification or the
unit has to change. The testbench follows the specification until then.

## Notes for the specification

* `build_null_o` is not checked when the only null-key build rows come after
  the full boundary, because "seen since clear_i" does not say whether such
  a row counts.
* The capacity-8 case of the first design-review finding (A A B C D E A)
  assumed four-entry stripes and does not overflow under either rule, so
  hash_v_boundary_pair uses capacity 5 with A A B C D followed by E and a
  younger A.
* A hash_cfg_t capacity of zero is not tested, because qae_cmd never passes
  it.
