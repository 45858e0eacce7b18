"""Join oracle on NumPy: sorted normalized keys and searchsorted ranges."""

import numpy as np

from qae_keys import NULL_ROW, join_key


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
    key_types = case["key_types"]
    op = case["op"]
    fmt = case["fmt"]
    bkeys, bnull = _key_array(key_types, case["build_keys"])
    pkeys, pnull = _key_array(key_types, case["probe_keys"])
    nb = len(bnull)
    npr = len(pnull)
    pay = np.zeros(nb, dtype=np.uint64)
    if case["payload_en"] and fmt == 1:
        pay = np.array([0 if v is None else v for v in case["build_payload"]],
                       dtype=np.uint64)

    # Capacity: a new key takes one entry, and its further rows fill stripes
    # of 1, 2, then 4 entries, each allocated whole and cut at the capacity
    capacity = case["capacity"] or table_entries
    nonnull_rows = np.flatnonzero(~bnull)
    if len(nonnull_rows):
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
    bidx = np.flatnonzero(~bnull)
    pidx = np.flatnonzero(~pnull)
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
    unmatched_p = np.flatnonzero(~matched_probe)
    unmatched_b = np.flatnonzero(~build_hit)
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
        if bnull.any():
            out = probe_only(np.zeros(0, dtype=np.int64))
            rows_in = nb
        elif nb == 0:
            out = probe_only(np.arange(npr))
        else:
            out = probe_only(np.flatnonzero(~matched_probe & ~pnull))
    else:
        raise ValueError(op)

    records = sorted((int(p), int(b), int(v)) for p, b, v in out)
    return 0, 0, rows_in, records, len(records)
