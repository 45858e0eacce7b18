#!/usr/bin/env python3
"""Generate join cases from dv/tests/cases with the sqlite3 and NumPy results.

The script fails when the two oracles disagree or miss a hand-worked result.
"""

import argparse
import json
import pathlib
import random
import sys

import oracle_numpy
import oracle_sqlite
from qae_keys import (ERR, OPS, PRED_OPS, TYPE_CODES, CANON_NAN, crc32c, f64_raw, join_key,
                      is_signed, key_bytes, signed_value, sort_key, value_bits)

RECORD_BYTES = {"pair": 8, "pair_payload": 16, "row_id": 4}
SORT_RECORD_BYTES = {0: 32, 1: 16, 2: 4}


# Value generation

def random_f64(rng):
    """A finite double spread over many exponents, or a special value."""
    pick = rng.random()
    if pick < 0.05:
        return 0
    if pick < 0.08:
        return f64_raw(float("inf"))
    if pick < 0.11:
        return f64_raw(float("-inf"))
    if pick < 0.14:
        return CANON_NAN
    if pick < 0.17:
        return rng.randrange(1, 1 << 52) | (rng.getrandbits(1) << 63)
    exponent = rng.randrange(1, 0x7FF)
    return (rng.getrandbits(1) << 63) | (exponent << 52) | rng.getrandbits(52)


def variant_f64(rng, raw):
    """Another bit pattern of the same key: -0.0 for zero, any NaN for NaN."""
    if raw == 0 and rng.random() < 0.5:
        return 0x8000000000000000
    if raw == CANON_NAN:
        choice = rng.randrange(4)
        mantissa = [1 << 51, 1, rng.randrange(1, 1 << 52), (1 << 52) - 1][choice]
        return (rng.getrandbits(1) << 63) | (0x7FF << 52) | mantissa
    return raw


def random_value(rng, type_name, width, special):
    if type_name == "f64":
        if special:
            return random_f64(rng)
        return f64_raw(rng.uniform(-1e6, 1e6))
    bits = 8 * width if type_name == "bytes" else value_bits(type_name)
    return rng.getrandbits(bits)


def parse_value(token, type_name):
    """Explicit value of a spec: int, null, float text or raw:0x..."""
    if token is None:
        return None
    if isinstance(token, bool):
        raise ValueError("boolean value")
    if isinstance(token, int):
        bits = value_bits(type_name) if type_name != "bytes" else 128
        return token & ((1 << bits) - 1)
    if isinstance(token, float):
        return f64_raw(token)
    if token.startswith("raw:"):
        return int(token[4:], 16)
    if token.startswith("hex:"):
        return int(token[4:], 16)
    return f64_raw(float(token))


class KeyPool:
    """Distinct key tuples, distinct by their normalized key."""

    def __init__(self, rng, key_types, special, domain):
        self.rng = rng
        self.key_types = key_types
        self.special = special
        self.domain = domain
        self.seen = set()
        self.keys = []

    def any_key(self):
        raws = []
        for type_name, width in self.key_types:
            if self.domain and type_name != "f64":
                bits = 8 * width if type_name == "bytes" else value_bits(type_name)
                raws.append(self.rng.randrange(min(self.domain, 1 << bits)))
            else:
                raws.append(random_value(self.rng, type_name, width, self.special))
        return tuple(raws)

    def draw(self):
        for _ in range(10000):
            raws = self.any_key()
            key = join_key(self.key_types, raws)
            if key not in self.seen:
                self.seen.add(key)
                self.keys.append(raws)
                return raws
        raise RuntimeError("key domain exhausted")

    def take(self, count):
        while len(self.keys) < count:
            self.draw()
        return self.keys[:count]

    def emit(self, raws):
        """A row's raw values for a pool key, with float variants."""
        return tuple(variant_f64(self.rng, r) if t == "f64" else r
                     for (t, _), r in zip(self.key_types, raws))


def build_side_keys(rng, pool, side):
    rows = side["rows"]
    dist = side.get("dist", "unique")
    if dist == "unique":
        keys = list(pool.take(rows))
    elif dist.startswith("each:"):
        times = int(dist[5:])
        keys = [k for k in pool.take(rows // times) for _ in range(times)]
        keys += keys[:rows - len(keys)]
    elif dist == "uniform":
        distinct = pool.take(side.get("distinct", max(1, rows // 4)))
        keys = [rng.choice(distinct) for _ in range(rows)]
    elif dist == "single":
        keys = [pool.take(1)[0]] * rows
    elif dist.startswith("hot:"):
        hot = round(float(dist[4:]) * rows)
        rest = pool.take(rows - hot + 1)
        keys = [rest[0]] * hot + list(rest[1:])
    else:
        raise ValueError(f"unknown distribution {dist}")
    rng.shuffle(keys)
    return keys


def probe_side_keys(rng, pool, build_keys, side):
    rows = side["rows"]
    dist = side.get("dist", "match")
    used = list(dict.fromkeys(build_keys))
    if dist == "each_key":
        times = side.get("times", 1)
        keys = [k for k in used for _ in range(times)]
        rng.shuffle(keys)
        return keys[:rows] if rows else keys
    match = side.get("match", 0.5)
    keys = []
    for _ in range(rows):
        if used and rng.random() < match:
            keys.append(rng.choice(used))
        elif pool.domain:
            # A small domain runs out of fresh keys, so a miss may still hit
            keys.append(pool.any_key())
        else:
            keys.append(pool.draw())
    return keys


def hash_prefix(key_types, raws):
    """Hash bits [31:20], which name a key's partitions at levels 0 and 1."""
    return crc32c(join_key(key_types, raws)) >> 20


def twin_key(pool, key_types, prefix):
    """A new key of the pool whose hash bits [31:20] equal prefix."""
    for _ in range(1 << 20):
        raws = pool.any_key()
        key = join_key(key_types, raws)
        if key not in pool.seen and hash_prefix(key_types, raws) == prefix:
            pool.seen.add(key)
            pool.keys.append(raws)
            return raws
    raise RuntimeError("no twin key found")


def segment_keys(rng, pool, key_types, base_build, build, probe, bitmap_rows):
    """Probe keys whose level-1 partition of the hot build key holds exactly
    segments * bitmap_rows + extra rows.

    The partition rows are hot_rows of the hot key, twin_rows of a second
    build key of the same partition, and rows of a third key of the same
    partition that is not in the build table. Hot rows sit on both sides of
    every segment boundary. other_rows rows of keys from other partitions and
    null_rows null keys are mixed in between. Returns (build, probe) raws,
    with None for a null probe key.
    """
    counts = {}
    for raws in base_build:
        counts[raws] = counts.get(raws, 0) + 1
    hot = max(counts, key=counts.get)
    prefix = hash_prefix(key_types, hot)
    matched_twin = twin_key(pool, key_types, prefix)
    missing_twin = twin_key(pool, key_types, prefix)

    # Build side gets twin rows at random places
    base_build = list(base_build)
    for _ in range(build.get("twin_rows", 0)):
        base_build.insert(rng.randrange(len(base_build) + 1), matched_twin)

    size = probe["segments"] * bitmap_rows + probe.get("extra", 0)
    part = [missing_twin] * size
    edges = {0, size - 1}
    for k in range(1, probe["segments"] + 1):
        edges |= {k * bitmap_rows - 1, k * bitmap_rows}
    edges = sorted(r for r in edges if 0 <= r < size)
    free = [r for r in range(size) if r not in edges]
    extra_hot = max(0, probe.get("hot_rows", 0) - len(edges))
    picked = rng.sample(free, extra_hot + probe.get("twin_rows", 0))
    for r in edges + picked[:extra_hot]:
        part[r] = hot
    for r in picked[extra_hot:]:
        part[r] = matched_twin

    elsewhere = [k for k in dict.fromkeys(base_build) if hash_prefix(key_types, k) != prefix]
    others = []
    for _ in range(probe.get("other_rows", 0)):
        if elsewhere and rng.random() < probe.get("match", 0.5):
            others.append(rng.choice(elsewhere))
            continue
        raws = pool.draw()
        while hash_prefix(key_types, raws) == prefix:
            raws = pool.draw()
        others.append(raws)
    others += [None] * probe.get("null_rows", 0)
    rng.shuffle(others)

    total = size + len(others)
    spots = set(rng.sample(range(total), len(others)))
    keys, inside, outside = [], iter(part), iter(others)
    for r in range(total):
        keys.append(next(outside) if r in spots else next(inside))
    return base_build, keys


def apply_nulls(rng, keys, ratio, ncols):
    out = []
    for raws in keys:
        if ratio and rng.random() < ratio:
            raws = list(raws)
            if ncols > 1 and rng.random() < 0.5:
                raws = [None] * ncols
            else:
                raws[rng.randrange(ncols)] = None
            raws = tuple(raws)
        out.append(raws)
    return out


# Case assembly

def small_value(rng, type_name, width, domain):
    """A value from a small domain, so that predicates and sort keys meet."""
    if type_name == "f64":
        return variant_f64(rng, random_f64(rng)) if rng.random() < 0.5 else \
            f64_raw(float(rng.randrange(-domain, domain)))
    bits = 8 * width if type_name == "bytes" else value_bits(type_name)
    value = rng.randrange(-domain, domain) if type_name.startswith("i") else rng.randrange(domain)
    return value & ((1 << bits) - 1)


def add_pred_columns(rng, spec, columns_of, key_cols_of):
    """Predicates of a spec, each on a key column or on a column of its own.

    Returns (side, role, op, constant) tuples; columns are added to columns_of.
    """
    preds = []
    for index, pred in enumerate(spec.get("preds", [])):
        side = pred.get("side", "build")
        columns = columns_of[side]
        rows = len(columns[0]["values"]) if columns else 0
        col = pred.get("col", "new")
        if col.startswith("key:"):
            role = ("key", int(col[4:]))
            target = next(c for c in columns if c["role"] == role)
        else:
            role = ("pred", index)
            width = pred.get("width", 8)
            null_ratio = pred.get("null_ratio", 0.0)
            values = [None if rng.random() < null_ratio else
                      small_value(rng, pred["type"], width, pred.get("domain", 8))
                      for _ in range(rows)]
            target = {"role": role, "type": pred["type"], "width": width,
                      "nullable": any(v is None for v in values), "values": values}
            columns.append(target)
        if "value" in pred:
            constant = parse_value(pred["value"], target["type"])
        else:
            present = [v for v in target["values"] if v is not None]
            constant = rng.choice(present) if present else 0
        # A signed constant is a signed 64-bit number, so a raw value is
        # sign-extended to keep the comparison the case means
        if is_signed(target["type"]):
            constant = signed_value(target["type"], constant)
        preds.append((side, role, pred["op"], constant & ((1 << 64) - 1)))
    return preds


def make_sort_case(name, spec):
    rng = random.Random(spec.get("seed", 1))
    rows = len(spec["explicit"]) if "explicit" in spec else spec["rows"]
    null_ratio = spec.get("null_ratio", 0.0)
    domain = spec.get("domain", 16)
    keys = []
    columns = []
    for k, key in enumerate(spec["keys"]):
        type_name, width = key["type"], key.get("width", 8)
        nullable = key.get("nullable", null_ratio > 0)
        if "explicit" in spec:
            values = [parse_value(row[k], type_name) for row in spec["explicit"]]
        else:
            values = [None if nullable and rng.random() < null_ratio else
                      small_value(rng, type_name, width, domain) for _ in range(rows)]
        nullable = nullable or any(v is None for v in values)
        keys.append((type_name, width, nullable, bool(key.get("desc", False)),
                     bool(key.get("nulls_last", False))))
        columns.append({"role": ("key", k), "type": type_name, "width": width,
                        "nullable": nullable, "values": values})
    rows = len(columns[0]["values"])
    payload_en = "payload" in spec
    if payload_en:
        values = [None if rng.random() < spec["payload"].get("null_ratio", 0.0) else
                  rng.getrandbits(64) for _ in range(rows)]
        columns.append({"role": ("payload", 0), "type": "u64", "width": 8,
                        "nullable": any(v is None for v in values), "values": values})
    preds = add_pred_columns(rng, spec, {"build": columns, "probe": []}, None)
    rng.shuffle(columns)

    def column_of(role):
        return next(i for i, c in enumerate(columns) if c["role"] == role)

    return {
        "name": name, "op": "sort", "fmt": spec.get("fmt", 0), "capacity": spec.get("capacity", 0),
        "grace": False, "out_lines": spec.get("out_lines", 0),
        "page_rows": spec.get("page_rows", 1024), "enc_mode": spec.get("enc_mode", -1),
        "tag": spec.get("tag", rng.getrandbits(32)), "topk": spec.get("topk", 0),
        "sort_keys": keys, "key_types": [(k[0], k[1]) for k in keys],
        "payload_en": payload_en,
        "payload_col": column_of(("payload", 0)) if payload_en else 0,
        "build_key_col": [column_of(("key", k)) for k in range(len(keys))],
        "probe_key_col": [0] * len(keys),
        "build_cols": columns, "probe_cols": [], "build_keys": [], "probe_keys": [],
        "preds": [(0, column_of(role), op, const) for _, role, op, const in preds],
        "expect": spec.get("expect"),
    }


def make_case(name, spec, table_entries, bitmap_rows=32768):
    if spec["op"] == "sort":
        return make_sort_case(name, spec)
    rng = random.Random(spec.get("seed", 1))
    key_types = [(k["type"], k.get("width", 8)) for k in spec["keys"]]
    ncols = len(key_types)
    op = spec["op"]
    fmt = spec.get("fmt", 0)
    payload_spec = spec.get("payload")
    payload_en = payload_spec is not None

    if "explicit" in spec:
        explicit = spec["explicit"]
        build_keys, build_payload = [], []
        for row in explicit["build"]:
            build_keys.append(tuple(parse_value(v, t) for v, (t, _) in zip(row, key_types)))
            build_payload.append(parse_value(row[ncols], payload_spec["type"])
                                 if payload_en else None)
        probe_keys = [tuple(parse_value(v, t) for v, (t, _) in zip(row, key_types))
                      for row in explicit["probe"]]
    else:
        pool = KeyPool(rng, key_types, spec.get("special", False), spec.get("domain", 0))
        build = spec["build"]
        probe = spec["probe"]
        base_build = build_side_keys(rng, pool, build) if build["rows"] else []
        if probe.get("dist") == "segment":
            base_build, base_probe = segment_keys(rng, pool, key_types, base_build, build, probe,
                                                  bitmap_rows)
        else:
            base_probe = probe_side_keys(rng, pool, base_build, probe)
        build_keys = [pool.emit(k) for k in base_build]
        probe_keys = [(None,) * ncols if k is None else pool.emit(k) for k in base_probe]
        build_keys = apply_nulls(rng, build_keys, build.get("null_ratio", 0.0), ncols)
        probe_keys = apply_nulls(rng, probe_keys, probe.get("null_ratio", 0.0), ncols)
        build_payload = []
        for _ in build_keys:
            if not payload_en:
                build_payload.append(None)
            elif rng.random() < payload_spec.get("null_ratio", 0.0):
                build_payload.append(None)
            else:
                build_payload.append(random_value(rng, payload_spec["type"],
                                                  payload_spec.get("width", 8), False))

    # Tables: key columns, payload, fillers, in a seeded column order
    def layout(keys, payloads, extra, with_payload, forced_nullable):
        columns = []
        for k, (type_name, width) in enumerate(key_types):
            values = [raws[k] for raws in keys]
            columns.append({"role": ("key", k), "type": type_name, "width": width,
                            "nullable": forced_nullable or any(v is None for v in values),
                            "values": values})
        if with_payload and spec.get("payload_key") is None:
            columns.append({"role": ("payload", 0), "type": payload_spec["type"],
                            "width": payload_spec.get("width", 8),
                            "nullable": any(v is None for v in payloads),
                            "values": payloads})
        for _ in range(extra):
            columns.append({"role": ("filler", 0), "type": "u32", "width": 4,
                            "nullable": False,
                            "values": [rng.getrandbits(32) for _ in keys]})
        if spec.get("shuffle_cols", True):
            rng.shuffle(columns)
        return columns

    forced = spec.get("nullable", False)
    build_cols = layout(build_keys, build_payload, spec.get("build", {}).get("extra_cols", 1),
                        payload_en, forced)
    probe_cols = layout(probe_keys, None, spec.get("probe", {}).get("extra_cols", 0),
                        False, forced)

    pred_specs = add_pred_columns(rng, spec, {"build": build_cols, "probe": probe_cols}, None)
    if pred_specs and spec.get("shuffle_cols", True):
        rng.shuffle(build_cols)
        rng.shuffle(probe_cols)

    def column_of(columns, role):
        return next(i for i, c in enumerate(columns) if c["role"] == role)

    build_key_col = [column_of(build_cols, ("key", k)) for k in range(ncols)]
    probe_key_col = [column_of(probe_cols, ("key", k)) for k in range(ncols)]
    if not payload_en:
        payload_col = 0
    elif spec.get("payload_key") is not None:
        payload_col = build_key_col[spec["payload_key"]]
        build_payload = [raws[spec["payload_key"]] for raws in build_keys]
    else:
        payload_col = column_of(build_cols, ("payload", 0))

    # Capacity relative to the entries the build side needs ("short:N" or
    # "exact"): one per distinct key plus whole stripes of 1, 2, then 4
    capacity = spec.get("capacity", 0)
    if isinstance(capacity, str):
        rows_of_key = {}
        for raws in build_keys:
            key = join_key(key_types, raws)
            if key is not None:
                rows_of_key[key] = rows_of_key.get(key, 0) + 1
        needed = 0
        for rows in rows_of_key.values():
            stripes = [1, 2] + [4] * max(0, (rows - 4 + 3) // 4)
            taken = 1
            for size in stripes:
                if taken >= rows:
                    break
                taken += size
            needed += taken
        capacity = needed if capacity == "exact" else needed - int(capacity[6:])

    preds = [(int(side == "probe"),
              column_of(build_cols if side == "build" else probe_cols, role), pred_op, const)
             for side, role, pred_op, const in pred_specs]

    return {
        "name": name, "op": op, "fmt": fmt,
        "capacity": capacity, "grace": bool(spec.get("grace", False)), "topk": 0,
        "preds": preds,
        "out_lines": spec.get("out_lines", 0),
        "page_rows": spec.get("page_rows", 1024),
        "enc_mode": spec.get("enc_mode", -1),
        "tag": spec.get("tag", rng.getrandbits(32)),
        "key_types": key_types, "payload_en": payload_en, "payload_col": payload_col,
        "build_key_col": build_key_col, "probe_key_col": probe_key_col,
        "build_cols": build_cols, "probe_cols": probe_cols,
        "build_keys": build_keys, "probe_keys": probe_keys,
        "build_payload": build_payload,
        "expect": spec.get("expect"),
    }


def record_bytes(case):
    if case["op"] == "sort":
        return SORT_RECORD_BYTES[case["fmt"]]
    if case["op"] in ("semi", "anti", "not_in"):
        return RECORD_BYTES["row_id"]
    return RECORD_BYTES["pair_payload"] if case["fmt"] == 1 else RECORD_BYTES["pair"]


def finish(case, outcome):
    """Apply the output region limit to an oracle's relational outcome."""
    status, detail, rows_in, records, total = outcome
    rows_out = total
    if status == 0 and case["out_lines"]:
        fit = case["out_lines"] * 64 // record_bytes(case)
        if total > fit:
            status, rows_out = ERR["ERR_OUT_OVERFLOW"], fit
    result = {"status": status, "detail": detail, "rows_in": rows_in,
              "rows_out": rows_out, "records": records}
    if case["op"] == "sort":
        result["sorted"] = True
    return result


def sort_by_key_encoding(case):
    """Third sort order, from the specification's 16-byte key alone."""
    rows = len(case["build_cols"][0]["values"]) if case["build_cols"] else 0
    keep = oracle_numpy.pred_mask(case, 0, rows)
    order = []
    for r in range(rows):
        if keep[r]:
            raws = [case["build_cols"][c]["values"][r] for c in case["build_key_col"]]
            order.append((sort_key(case["sort_keys"], raws), r))
    order.sort()
    if case["topk"]:
        order = order[:case["topk"]]
    return [r for _, r in order]


# Files

def hex_value(value):
    return "-" if value is None else format(value, "x")


def write_case(case, path):
    lines = ["qae_case 1", f"name {case['name']}"]
    lines.append("job {} {} {} {} {} {} {} {} {} {:x}".format(
        8 if case["op"] == "sort" else OPS[case["op"]], case["fmt"], case["capacity"],
        len(case["key_types"]),
        int(case["payload_en"]), case["payload_col"], case["out_lines"],
        case["page_rows"], case["enc_mode"], case["tag"]))
    order = case.get("sort_keys") or [(t, w, False, False, False) for t, w in case["key_types"]]
    for k, (type_name, width, _, desc, nulls_last) in enumerate(order):
        lines.append(f"key {k} {TYPE_CODES[type_name]} {width} "
                     f"{case['build_key_col'][k]} {case['probe_key_col'][k]} "
                     f"{int(desc)} {int(nulls_last)}")
    lines.append(f"topk {case['topk']}")
    lines.append(f"preds {len(case['preds'])}")
    for side, col, op, constant in case["preds"]:
        lines.append(f"pred {col} {side} {PRED_OPS[op]} {constant:x}")
    for side in ("build", "probe"):
        columns = case[f"{side}_cols"]
        rows = len(columns[0]["values"]) if columns else 0
        lines.append(f"table {side} {rows} {len(columns)}")
        for c, col in enumerate(columns):
            lines.append(f"col {c} {TYPE_CODES[col['type']]} {col['width']} "
                         f"{int(col['nullable'])}")
            values = [hex_value(v) for v in col["values"]]
            for i in range(0, len(values), 16):
                lines.append(" ".join(values[i:i + 16]))
    lines.append("end")
    path.write_text("\n".join(lines) + "\n")


def write_expected(result, source, path):
    if "sorted" in result:
        source += "-sort"
    lines = ["qae_expect 1", f"source {source}",
             f"status {result['status']} {result['detail']:x}",
             f"rows_in {result['rows_in'] if result['rows_in'] is not None else 0}",
             f"rows_out {result['rows_out']}",
             f"records {len(result['records'])}"]
    if "sorted" in result:
        lines += [f"{r:x} {v:x} {k:x}" for r, v, k in result["records"]]
    else:
        lines += [f"{p:x} {b:x} {v:x}" for p, b, v in result["records"]]
    lines.append("end")
    path.write_text("\n".join(lines) + "\n")


def check_expect(case, result):
    """Compare a hand-worked expectation of the spec with an oracle result."""
    expect = case["expect"]
    if not expect:
        return None
    status = ERR[expect.get("status", "OK")]
    if status != result["status"]:
        return f"status {result['status']}, hand-worked {status}"
    if "detail" in expect and expect["detail"] != result["detail"]:
        return f"detail {result['detail']}, hand-worked {expect['detail']}"
    if "rows_out" in expect and expect["rows_out"] != result["rows_out"]:
        return f"rows_out {result['rows_out']}, hand-worked {expect['rows_out']}"
    if "order" in expect and expect["order"] != [r for r, _, _ in result["records"]]:
        return f"order {[r for r, _, _ in result['records']]}, hand-worked {expect['order']}"
    if "records" in expect:
        want = sorted(tuple(r) for r in expect["records"])
        if want != result["records"]:
            return f"records {result['records']}, hand-worked {want}"
    return None


def write_vectors(path, seed=7, count=400):
    """Single rows with their join key, sort key and both hashes."""
    rng = random.Random(seed)
    types = list(TYPE_CODES)
    lines = ["qae_vectors 1"]
    for _ in range(count):
        columns, raws, total = [], [], 0
        for _ in range(rng.randrange(1, 5)):
            type_name = rng.choice(types)
            width = rng.randrange(1, 17) if type_name == "bytes" else 8
            nullable = rng.random() < 0.5
            size = key_bytes(type_name, width) + int(nullable)
            if total + size > 16:
                break
            total += size
            if type_name == "f64":
                raw = variant_f64(rng, random_f64(rng))
            else:
                raw = random_value(rng, type_name, width, False)
            if nullable and rng.random() < 0.3:
                raw = None
            columns.append((type_name, width, nullable, rng.random() < 0.5,
                            rng.random() < 0.5))
            raws.append(raw)
        if not columns:
            continue
        jkey = join_key([(c[0], c[1]) for c in columns], raws)
        skey = sort_key(columns, raws)
        hashed = jkey if jkey is not None else bytes(16)
        fields = [f"v {len(columns)}"]
        for (type_name, width, nullable, desc, nulls_last), raw in zip(columns, raws):
            fields.append(f"{TYPE_CODES[type_name]} {width} {hex_value(raw)} "
                          f"{int(nullable)} {int(desc)} {int(nulls_last)}")
        fields.append("-" if jkey is None else jkey.hex())
        fields.append(skey.hex())
        fields.append(format(crc32c(hashed), "x"))
        lines.append(" ".join(fields))
    lines.append("end")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cases", default="dv/tests/cases")
    parser.add_argument("--out", default="build/cases")
    parser.add_argument("--table-entries", type=int, default=32768)
    parser.add_argument("--bitmap-rows", type=int, default=32768,
                        help="probe rows of one segment of a chunked join")
    parser.add_argument("--only", nargs="*", default=None)
    args = parser.parse_args()

    out_root = pathlib.Path(args.out)
    out_root.mkdir(parents=True, exist_ok=True)
    write_vectors(out_root / "vectors.txt")
    failures = 0
    names = []
    specs = []
    for spec_path in sorted(pathlib.Path(args.cases).glob("*.json")):
        spec = json.loads(spec_path.read_text())
        # A spec with a list of ops gives one case per op, named <file>_<op>
        if "ops" not in spec:
            specs.append((spec_path.stem, spec))
            continue
        for op in spec["ops"]:
            one = {k: v for k, v in spec.items() if k not in ("ops", "per_op")}
            one["op"] = op
            for field, value in spec.get("per_op", {}).get(op, {}).items():
                one[field] = dict(one[field], **value) if isinstance(value, dict) else value
            specs.append((f"{spec_path.stem}_{op}", one))
    for name, spec in specs:
        if args.only and name not in args.only:
            continue
        try:
            case = make_case(name, spec, args.table_entries, args.bitmap_rows)
        except (RuntimeError, ValueError) as error:
            print(f"FAIL {name}: {error}")
            failures += 1
            continue
        by_sqlite = finish(case, oracle_sqlite.run(case, args.table_entries))
        by_numpy = finish(case, oracle_numpy.run(case, args.table_entries))
        problem = None
        if case["op"] == "sort" and [r for r, _, _ in by_sqlite["records"]] != \
                sort_by_key_encoding(case):
            problem = "sqlite3 order differs from the order of the specification's keys"
        elif by_sqlite != by_numpy:
            problem = "sqlite3 and NumPy disagree"
            for field in by_sqlite:
                if by_sqlite[field] != by_numpy[field]:
                    problem += f" on {field}"
        problem = problem or check_expect(case, by_sqlite)
        if problem:
            print(f"FAIL {name}: {problem}")
            failures += 1
            continue
        case_dir = out_root / name
        case_dir.mkdir(parents=True, exist_ok=True)
        write_case(case, case_dir / "case.txt")
        write_expected(by_sqlite, "sqlite3", case_dir / "expected_sqlite.txt")
        write_expected(by_numpy, "numpy", case_dir / "expected_numpy.txt")
        names.append(name)
        print(f"case {name}: status {by_sqlite['status']} records "
              f"{len(by_sqlite['records'])}")
    (out_root / "index.txt").write_text("".join(n + "\n" for n in names))
    if failures:
        print(f"{failures} case(s) failed")
        sys.exit(1)


if __name__ == "__main__":
    main()
