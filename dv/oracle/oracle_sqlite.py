"""Join and sort oracle on Python's sqlite3: the relational definition written as SQL."""

import sqlite3

from qae_keys import NULL_ROW, f64_canonical, f64_value, is_signed, signed_value, sort_key, \
    sql_value, value_bits, CANON_NAN

U64_MASK = (1 << 64) - 1
SQL_OPS = {"eq": "=", "ne": "<>", "lt": "<", "le": "<=", "gt": ">", "ge": ">="}


def order_value(type_name, width, raw):
    """A value whose SQL order is the column's order: signed integers as
    integers, unsigned 64-bit values and bytes as big-endian blobs, doubles as
    reals with NaN as the text 'NaN', which sorts after every number."""
    if raw is None:
        return None
    if type_name == "f64":
        raw = f64_canonical(raw)
        return "NaN" if raw == CANON_NAN else f64_value(raw)
    if type_name == "bytes":
        return raw.to_bytes(width, "big")
    if is_signed(type_name):
        return signed_value(type_name, raw)
    if value_bits(type_name) == 64:
        return raw.to_bytes(8, "big")
    return raw


def pred_constant(column, constant):
    """The 64-bit constant in the column's SQL order. A constant above every
    value of a narrow column is replaced by one just above the column's range,
    which keeps every comparison and fits sqlite3's integers."""
    type_name, width = column["type"], column["width"]
    if type_name == "f64":
        return order_value(type_name, width, constant)
    if is_signed(type_name):
        return constant - (1 << 64) if constant >> 63 else constant
    if type_name == "bytes":
        if width >= 8 or constant < 1 << (8 * width):
            return constant.to_bytes(width, "big")
        return b"\xff" * width + b"\x00"
    bits = value_bits(type_name)
    if bits == 64:
        return constant.to_bytes(8, "big")
    return min(constant, 1 << bits)


def _filter(db, name, source, columns, preds, side):
    """Table name holding the rows of source that pass the side's predicates.
    Predicate columns are loaded as c<index> beside the row ID."""
    mine = [(col, op, constant) for pred_side, col, op, constant in preds if pred_side == side]
    db.execute(f"CREATE TABLE {name}_pc (rid INTEGER PRIMARY KEY"
               + "".join(f", c{i}" for i in range(len(mine))) + ")")
    rows = len(columns[0]["values"]) if columns else 0
    values = []
    for r in range(rows):
        values.append([r] + [order_value(columns[col]["type"], columns[col]["width"],
                                         columns[col]["values"][r]) for col, _, _ in mine])
    marks = ", ".join("?" * (len(mine) + 1))
    db.executemany(f"INSERT INTO {name}_pc VALUES ({marks})", values)
    terms, args = [], []
    for i, (col, op, constant) in enumerate(mine):
        if op == "is_null":
            terms.append(f"c{i} IS NULL")
        elif op == "not_null":
            terms.append(f"c{i} IS NOT NULL")
        else:
            terms.append(f"c{i} {SQL_OPS[op]} ?")
            args.append(pred_constant(columns[col], constant))
    where = " AND ".join(terms) or "1"
    db.execute(f"CREATE TABLE {name} AS SELECT s.* FROM {source} AS s JOIN {name}_pc AS f "
               f"ON s.rid = f.rid WHERE {where}", args)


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
    if case["op"] == "sort":
        return run_sort(case)
    key_types = case["key_types"]
    ncols = len(key_types)
    op = case["op"]
    fmt = case["fmt"]
    build_keys = case["build_keys"]
    probe_keys = case["probe_keys"]
    payloads = case["build_payload"] if case["payload_en"] else None

    db = sqlite3.connect(":memory:")
    _load(db, "b_all", key_types, build_keys, payloads)
    _load(db, "p_all", key_types, probe_keys, None)
    preds = case.get("preds", [])
    _filter(db, "b", "b_all", case["build_cols"], preds, 0)
    _filter(db, "p", "p_all", case["probe_cols"], preds, 1)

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
    if case.get("grace"):
        ranked = []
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


def run_sort(case):
    """Return (status, detail, rows_in, records, fit) of a sort: ORDER BY over
    the key columns with their direction and null placement, then the row ID."""
    columns = case["build_cols"]
    rows = len(columns[0]["values"]) if columns else 0
    keys = case["sort_keys"]
    db = sqlite3.connect(":memory:")
    names = [f"k{k}" for k in range(len(keys))]
    db.execute("CREATE TABLE s_all (rid INTEGER PRIMARY KEY, " + ", ".join(names) + ", pay)")
    values = []
    for r in range(rows):
        row = [r]
        for c, (type_name, width, _, _, _) in zip(case["build_key_col"], keys):
            row.append(order_value(type_name, width, columns[c]["values"][r]))
        pay = columns[case["payload_col"]]["values"][r] if case["payload_en"] else 0
        row.append(None if pay is None else (pay - (1 << 64) if pay >= 1 << 63 else pay))
        values.append(row)
    db.executemany(f"INSERT INTO s_all VALUES ({', '.join('?' * (len(keys) + 2))})", values)
    _filter(db, "s", "s_all", columns, case.get("preds", []), 0)
    order = ", ".join(f"k{k} {'DESC' if desc else 'ASC'} NULLS {'LAST' if last else 'FIRST'}"
                      for k, (_, _, _, desc, last) in enumerate(keys))
    query = f"SELECT rid, pay FROM s ORDER BY {order}, rid"
    if case["topk"]:
        query += f" LIMIT {case['topk']}"
    fmt = case["fmt"]
    records = []
    for rid, pay in db.execute(query):
        payload = 0 if pay is None or fmt == 2 else pay & U64_MASK
        key = 0
        if fmt == 0:
            raws = [columns[c]["values"][rid] for c in case["build_key_col"]]
            key = int.from_bytes(sort_key(keys, raws), "big")
        records.append((rid, payload, key))
    db.close()
    return 0, 0, rows, records, len(records)
