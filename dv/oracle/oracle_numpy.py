"""Join and sort oracle on NumPy.

Joins use sorted normalized keys and searchsorted ranges. Predicates and
sorts work on the column values themselves, so they share no code with the
key encoding of the other oracles.
"""

import numpy as np

from qae_keys import (NULL_ROW, f64_canonical, f64_value, is_signed, join_key, signed_value,
                      sort_key, value_bits)


def _values(column):
    """Typed array of a column's non-null values (zero for nulls) and its null mask."""
    raw = column["values"]
    null = np.array([v is None for v in raw], dtype=bool)
    type_name = column["type"]
    if type_name == "f64":
        data = np.array([0.0 if v is None else f64_value(f64_canonical(v)) for v in raw],
                        dtype=np.float64)
    elif is_signed(type_name):
        data = np.array([0 if v is None else signed_value(type_name, v) for v in raw],
                        dtype=np.int64)
    elif type_name == "bytes":
        data = np.array([0 if v is None else v for v in raw], dtype=object)
    else:
        data = np.array([0 if v is None else v for v in raw], dtype=np.uint64)
    return data, null


def _constant(column, constant):
    """The 64-bit constant as the column's comparison reads it."""
    type_name = column["type"]
    if type_name == "f64":
        return f64_value(f64_canonical(constant))
    if is_signed(type_name):
        return constant - (1 << 64) if constant >> 63 else constant
    return constant


def _compare(data, column, constant):
    """(less, equal) masks against the constant, NaN equal to NaN above +inf."""
    if column["type"] == "f64":
        nan = np.isnan(data)
        if np.isnan(constant):
            return ~nan, nan
        return ~nan & (data < constant), ~nan & (data == constant)
    # Integers and bytes compare as Python integers, so a constant outside
    # the column's range needs no special case
    values = [int(v) for v in data]
    return (np.array([v < constant for v in values], dtype=bool),
            np.array([v == constant for v in values], dtype=bool))


def pred_mask(case, side, rows):
    """Rows of one side that pass every predicate on that side."""
    keep = np.ones(rows, dtype=bool)
    columns = case["probe_cols"] if side else case["build_cols"]
    for pred_side, col, op, constant in case.get("preds", []):
        if pred_side != side:
            continue
        data, null = _values(columns[col])
        if op == "is_null":
            keep &= null
            continue
        if op == "not_null":
            keep &= ~null
            continue
        less, equal = _compare(data, columns[col], _constant(columns[col], constant))
        passed = {"eq": equal, "ne": ~equal, "lt": less, "le": less | equal,
                  "gt": ~(less | equal), "ge": ~less}[op]
        keep &= passed & ~null
    return keep


def _key_array(key_types, keys):
    """(n, 2) uint64 array of normalized keys and a null mask."""
    hi = np.zeros(len(keys), dtype=np.uint64)
    lo = np.zeros(len(keys), dtype=np.uint64)
    null = np.zeros(len(keys), dtype=bool)
    for i, raws in enumerate(keys):
        key = join_key(key_types, raws)
        if key is None:
            null[i] = True
        else:
            hi[i] = int.from_bytes(key[:8], "big")
            lo[i] = int.from_bytes(key[8:], "big")
    return np.stack([hi, lo], axis=1), null


def _records(probe, build, payload):
    return np.stack([probe.astype(np.uint64), build.astype(np.uint64),
                     payload.astype(np.uint64)], axis=1)


def run(case, table_entries):
    """Return (status, detail, rows_in, records, fit) for one case."""
    if case["op"] == "sort":
        return run_sort(case)
    key_types = case["key_types"]
    op = case["op"]
    fmt = case["fmt"]
    bkeys, bnull = _key_array(key_types, case["build_keys"])
    pkeys, pnull = _key_array(key_types, case["probe_keys"])
    nb = len(bnull)
    npr = len(pnull)
    # Rows a predicate drops take no part, and keep their row IDs out
    bkeep = pred_mask(case, 0, nb)
    pkeep = pred_mask(case, 1, npr)
    pay = np.zeros(nb, dtype=np.uint64)
    if case["payload_en"] and fmt == 1:
        pay = np.array([0 if v is None else v for v in case["build_payload"]],
                       dtype=np.uint64)

    # Capacity: a new key takes one entry, and its further rows fill stripes
    # of 1, 2, then 4 entries, each allocated whole and cut at the capacity
    capacity = case["capacity"] or table_entries
    nonnull_rows = np.flatnonzero(~bnull & bkeep)
    if len(nonnull_rows) and not case.get("grace"):
        _, kid = np.unique(bkeys[nonnull_rows], axis=0, return_inverse=True)
        kid = kid.reshape(-1)
        stripes = np.zeros(int(kid.max()) + 1, dtype=np.int64)
        room = np.full(int(kid.max()) + 1, -1, dtype=np.int64)
        used = 0
        for row, key in zip(nonnull_rows, kid):
            if room[key] < 0:
                need = 1
            elif room[key] > 0:
                need = 0
            else:
                need = (1, 2, 4)[min(int(stripes[key]), 2)]
            if need and used >= capacity:
                return 15, int(row), None, [], 0
            if room[key] < 0:
                used += 1
                room[key] = 0
            elif need == 0:
                room[key] -= 1
            else:
                grant = min(need, capacity - used)
                used += grant
                stripes[key] += 1
                room[key] = grant - 1

    # Key identifiers shared by both sides
    bidx = np.flatnonzero(~bnull & bkeep)
    pidx = np.flatnonzero(~pnull & pkeep)
    both = np.concatenate([bkeys[bidx], pkeys[pidx]], axis=0)
    if len(both):
        _, ids = np.unique(both, axis=0, return_inverse=True)
        ids = ids.reshape(-1)
    else:
        ids = np.zeros(0, dtype=np.int64)
    bid = ids[:len(bidx)]
    pid = ids[len(bidx):]

    order = np.argsort(bid, kind="stable")
    sorted_bid = bid[order]
    start = np.searchsorted(sorted_bid, pid, side="left")
    stop = np.searchsorted(sorted_bid, pid, side="right")
    count = stop - start

    # Matched pairs
    total = int(count.sum())
    probe_rep = np.repeat(pidx, count)
    first = np.repeat(start, count)
    offset = np.arange(total) - np.repeat(np.cumsum(count) - count, count)
    build_rep = bidx[order[first + offset]] if total else np.zeros(0, dtype=np.int64)
    inner = _records(probe_rep, build_rep, pay[build_rep])

    # Unmatched sides
    matched_probe = np.zeros(npr, dtype=bool)
    matched_probe[pidx[count > 0]] = True
    build_hit = np.zeros(nb, dtype=bool)
    build_hit[bidx] = np.isin(bid, pid)
    unmatched_p = np.flatnonzero(~matched_probe & pkeep)
    unmatched_b = np.flatnonzero(~build_hit & bkeep)
    null_col_p = np.full(len(unmatched_p), NULL_ROW, dtype=np.uint64)
    left_only = _records(unmatched_p, null_col_p, np.zeros(len(unmatched_p)))
    right_only = _records(np.full(len(unmatched_b), NULL_ROW, dtype=np.uint64),
                          unmatched_b, pay[unmatched_b])

    def probe_only(rows):
        return _records(rows, np.full(len(rows), NULL_ROW, dtype=np.uint64),
                        np.zeros(len(rows)))

    rows_in = nb + npr
    if op == "inner":
        out = inner
    elif op == "left_outer":
        out = np.concatenate([inner, left_only])
    elif op == "right_outer":
        out = np.concatenate([inner, right_only])
    elif op == "full_outer":
        out = np.concatenate([inner, left_only, right_only])
    elif op == "semi":
        out = probe_only(np.flatnonzero(matched_probe))
    elif op == "anti":
        out = probe_only(unmatched_p)
    elif op == "not_in":
        if (bnull & bkeep).any():
            out = probe_only(np.zeros(0, dtype=np.int64))
            rows_in = nb
        elif not bkeep.any():
            out = probe_only(np.flatnonzero(pkeep))
        else:
            out = probe_only(np.flatnonzero(~matched_probe & ~pnull & pkeep))
    else:
        raise ValueError(op)

    records = sorted((int(p), int(b), int(v)) for p, b, v in out)
    return 0, 0, rows_in, records, len(records)


def _rank(column, desc, nulls_last):
    """Dense rank of every row's value in the column's SQL order with the
    sort's direction and null placement."""
    data, null = _values(column)
    if column["type"] == "bytes":
        data = np.array([int(v) for v in data], dtype=object)
    values = data[~null]
    rank = np.zeros(len(data), dtype=np.int64)
    if len(values):
        # np.unique sorts NaN last and folds -0.0 into +0.0
        _, inverse = np.unique(values, return_inverse=True)
        inverse = inverse.reshape(-1).astype(np.int64)
        if desc:
            inverse = inverse.max() - inverse
        rank[~null] = inverse + 1
    top = int(rank.max()) + 1 if len(rank) else 1
    rank[null] = top if nulls_last else 0
    return rank


def run_sort(case):
    """Return (status, detail, rows_in, records, fit) of a sort, records in order."""
    columns = case["build_cols"]
    rows = len(columns[0]["values"]) if columns else 0
    keep = pred_mask(case, 0, rows)
    ranks = [_rank(columns[c], desc, nulls_last)
             for c, (_, _, _, desc, nulls_last) in zip(case["build_key_col"], case["sort_keys"])]
    row_ids = np.arange(rows)
    # lexsort takes its primary key last
    order = np.lexsort([row_ids] + ranks[::-1]) if rows else row_ids
    order = [int(r) for r in order if keep[r]]
    if case["topk"]:
        order = order[:case["topk"]]
    fmt = case["fmt"]
    records = []
    for r in order:
        payload = 0
        if case["payload_en"] and fmt != 2:
            value = columns[case["payload_col"]]["values"][r]
            payload = 0 if value is None else value
        key = 0
        if fmt == 0:
            raws = [columns[c]["values"][r] for c in case["build_key_col"]]
            key = int.from_bytes(sort_key(case["sort_keys"], raws), "big")
        records.append((r, payload, key))
    return 0, 0, rows, records, len(records)
