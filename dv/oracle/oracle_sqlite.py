"""Join oracle on Python's sqlite3: the relational definition written as SQL."""

import sqlite3

from qae_keys import NULL_ROW, sql_value

U64_MASK = (1 << 64) - 1


def _load(db, name, key_types, keys, payloads):
    key_names = [f"k{k}" for k in range(len(key_types))]
    # Untyped columns, so no affinity converts 'NaN' text or blobs
    db.execute(f"CREATE TABLE {name} (rid INTEGER PRIMARY KEY, "
               + ", ".join(key_names) + ", pay)")
    rows = []
    for rid, raws in enumerate(keys):
        values = [sql_value(t, w, raw) for (t, w), raw in zip(key_types, raws)]
        pay = payloads[rid] if payloads is not None else 0
        if pay is not None and pay >= 1 << 63:
            pay -= 1 << 64
        rows.append([rid] + values + [pay])
    marks = ", ".join("?" * (len(key_types) + 2))
    db.executemany(f"INSERT INTO {name} VALUES ({marks})", rows)


def run(case, table_entries):
    """Return (status, detail, rows_in, records, fit) for one case."""
    key_types = case["key_types"]
    ncols = len(key_types)
    op = case["op"]
    fmt = case["fmt"]
    build_keys = case["build_keys"]
    probe_keys = case["probe_keys"]
    payloads = case["build_payload"] if case["payload_en"] else None

    db = sqlite3.connect(":memory:")
    _load(db, "b", key_types, build_keys, payloads)
    _load(db, "p", key_types, probe_keys, None)

    match = " AND ".join(f"p.k{k} = b.k{k}" for k in range(ncols))
    not_null_b = " AND ".join(f"b.k{k} IS NOT NULL" for k in range(ncols))

    # Capacity: the first row of a key takes an entry. Row n of a key (from
    # zero) opens a stripe when n is 1, 2, or 4 and up in steps of four, and a
    # stripe cut short at the capacity leaves no room for the rows after it.
    capacity = case["capacity"] or table_entries
    key_list = ", ".join(f"k{k}" for k in range(ncols))
    ranked = db.execute(
        f"SELECT rid, ROW_NUMBER() OVER (PARTITION BY {key_list} ORDER BY rid) - 1, "
        f"{key_list} FROM b WHERE {not_null_b.replace('b.', '')} ORDER BY rid").fetchall()
    used = 0
    room_end = {}
    for rid, rank, *key in ranked:
        key = tuple(key)
        if rank == 0:
            size = 1
        elif rank in (1, 2) or (rank >= 4 and rank % 4 == 0):
            size = 1 if rank == 1 else (2 if rank == 2 else 4)
        else:
            size = 0
        if size == 0 and rank < room_end.get(key, 0):
            continue
        if used >= capacity:
            return 15, rid, None, [], 0
        grant = min(size if size else 1, capacity - used)
        used += grant
        room_end[key] = rank + grant

    build_rows = len(build_keys)
    rows_in = build_rows + len(probe_keys)
    pay = "coalesce(b.pay, 0)" if fmt == 1 else "0"
    null_rid = NULL_ROW

    inner = f"SELECT p.rid, b.rid, {pay} FROM p JOIN b ON {match}"
    left_only = (f"SELECT p.rid, {null_rid}, 0 FROM p WHERE NOT EXISTS "
                 f"(SELECT 1 FROM b WHERE {match})")
    right_only = (f"SELECT {null_rid}, b.rid, {pay} FROM b WHERE NOT EXISTS "
                  f"(SELECT 1 FROM p WHERE {match})")
    semi = (f"SELECT p.rid, {null_rid}, 0 FROM p WHERE EXISTS "
            f"(SELECT 1 FROM b WHERE {match})")

    if op == "inner":
        query = inner
    elif op == "left_outer":
        query = f"{inner} UNION ALL {left_only}"
    elif op == "right_outer":
        query = f"{inner} UNION ALL {right_only}"
    elif op == "full_outer":
        query = f"{inner} UNION ALL {left_only} UNION ALL {right_only}"
    elif op == "semi":
        query = semi
    elif op == "anti":
        query = left_only
    elif op == "not_in":
        # SQL's own NOT IN gives the three-valued rule of the spec
        query = f"SELECT p.rid, {null_rid}, 0 FROM p WHERE p.k0 NOT IN (SELECT k0 FROM b)"
        has_null = db.execute("SELECT count(*) FROM b WHERE k0 IS NULL").fetchone()[0]
        if has_null:
            rows_in = build_rows
    else:
        raise ValueError(op)

    records = [(p & 0xFFFFFFFF, b & 0xFFFFFFFF, v & U64_MASK)
               for p, b, v in db.execute(query)]
    db.close()
    return 0, 0, rows_in, sorted(records), len(records)
