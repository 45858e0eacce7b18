#!/usr/bin/env python3
"""Draws one-line RTL faults with shuf and appends them to the mutant table."""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "old text", "new text", "catching test", "status",
           "anchor"]
WORK = "build/mutants/draw"
NOT_UNITS = ("lib", "pkg", "include")

CONTROL_NAME = re.compile(
    r"(state|fsm|valid|ready|_en\b|enable|count|cnt|ptr|pointer|busy|done|req|gnt|grant|full|"
    r"empty|last|phase|pending|credit|stall|flush|start|idle|active|sel|head|tail|abort|err|"
    r"load|take|fire|push|pop|commit|issue|hold|retire|accept|alloc|free)",
    re.IGNORECASE)
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?([A-Za-z_][\w.\[\]:+\-*' ]*?)\s*(<=|=)(?!=)\s*(.+)$")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\((.*)\)\s*(begin)?\s*$")


def swap(pattern, replacement):
    def apply(text):
        new, count = re.subn(pattern, replacement, text, count=1)
        return new if count else None
    return apply


def invert_condition(text):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*\()(.*)(\)\s*(?:begin)?\s*)$", text)
    if not match:
        return None
    return f"{match.group(1)}!({match.group(2)}){match.group(3)}"


def hold_register(text):
    match = re.match(r"^(\s*)(\w+)_q(\s*<=\s*)\2_d(\s*;.*)$", text)
    if not match:
        return None
    return f"{match.group(1)}{match.group(2)}_q{match.group(3)}{match.group(2)}_q{match.group(4)}"


def drop_term(text):
    new, count = re.subn(r"\s*(&&|\|\|)\s*!?[\w.]+(\[[^\]]*\])?(?=\s*[;)])", "", text, count=1)
    return new if count else None


# Fixed operator list, tried in this order for applicability
OPERATORS = [
    ("eq-to-ne", swap(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne-to-eq", swap(r"!=(?!=)", "==")),
    ("and-to-or", swap(r"&&", "||")),
    ("or-to-and", swap(r"\|\|", "&&")),
    ("plus-to-minus", swap(r"(?<=\s)\+(?=\s)", "-")),
    ("minus-to-plus", swap(r"(?<=\s)-(?=\s)", "+")),
    ("lt-to-le", swap(r"(?<=\s)<(?=\s)", "<=")),
    ("gt-to-ge", swap(r"(?<=\s)>(?=\s)", ">=")),
    ("ge-to-gt", swap(r"(?<=\s)>=(?=\s)", ">")),
    ("invert-condition", invert_condition),
    ("drop-term", drop_term),
    ("drop-not", swap(r"!(?=[\w(])", "")),
    ("one-to-zero", swap(r"1'b1", "1'b0")),
    ("zero-to-one", swap(r"1'b0", "1'b1")),
    ("ones-to-zeros", swap(r"(?<![\w'])'1\b", "'0")),
    ("zeros-to-ones", swap(r"(?<![\w'])'0\b", "'1")),
    ("xor-to-or", swap(r"(?<=\s)\^(?=\s)", "|")),
    ("hold-register", hold_register),
]


def units():
    found = []
    for path in sorted(glob.glob("rtl/*/")):
        name = os.path.basename(os.path.dirname(path))
        if name not in NOT_UNITS:
            found.append(name)
    return found


def candidates(unit):
    """(file, line number, text, is_control) for assignment and condition lines."""
    found = []
    for path in sorted(glob.glob(f"rtl/{unit}/*.sv")):
        depth = 0
        in_block = False
        in_sim_only = 0
        reset_level = None
        skip_next = False
        with open(path) as handle:
            lines = handle.read().split("\n")
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0]
            stripped = code.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_sim_only += 1
            elif in_sim_only and stripped.startswith("`endif"):
                in_sim_only -= 1
            if re.match(r"^\s*always(_ff|_comb|_latch)?\b", code):
                in_block = True
                depth = 0
            opens = len(re.findall(r"\bbegin\b|\bcase[zx]?\b", code))
            closes = len(re.findall(r"\bend\b|\bendcase\b", code))

            # Reset branches only load constants, so they are left out
            if reset_level is not None and depth - closes < reset_level:
                reset_level = None
            if re.search(r"\bif\s*\(\s*!\s*rst_\w*\s*\)", code):
                if opens:
                    reset_level = depth + opens
                else:
                    skip_next = not stripped.endswith(";")
                depth += opens - closes
                continue
            usable = (reset_level is None and not skip_next and not in_sim_only and stripped
                      and "\t" not in text and "`" not in code and "$" not in code
                      and not stripped.startswith(("logic", "localparam", "typedef")))
            if stripped:
                skip_next = False
            if usable:
                assignment = ASSIGNMENT.match(code)
                condition = CONDITION.match(code)
                is_assign = code.lstrip().startswith("assign ")
                if condition and in_block:
                    found.append((path, number, text, True))
                elif assignment and (in_block or is_assign) and code.rstrip().endswith(";"):
                    target = assignment.group(2)
                    is_control = bool(CONTROL_NAME.search(target))
                    found.append((path, number, text, is_control))
            if in_block:
                depth += opens - closes
                if depth <= 0 and (closes or stripped.endswith(";")):
                    in_block = False
    return found


def anchor_of(path, number, text):
    """A line near the drawn line that tells apart the copies of its text, for the
    runner (see anchor_of in run_mutants.py)."""
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import run_mutants
    with open(path) as handle:
        lines = handle.read().split("\n")
    return run_mutants.anchor_of(lines, number - 1, text.strip())


def random_source(seed, path, size=1 << 20):
    """Deterministic byte stream for shuf, derived from the seed text."""
    with open(path, "wb") as handle:
        counter = 0
        written = 0
        while written < size:
            block = hashlib.sha256(f"{seed}:{counter}".encode()).digest()
            handle.write(block)
            written += len(block)
            counter += 1


def draw(lines, count, source, name):
    if count == 0 or not lines:
        return []
    path = os.path.join(WORK, name + ".txt")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", path],
                            stdout=subprocess.PIPE, text=True, check=True)
    return result.stdout.split()


def draw_per_file(pool, seed):
    """One line of every file that has one, from its control and data lines in turn.

    A draw across many files leaves small files without a row, so this draw takes each
    file on its own. Files in sorted order take control first, then data, and a file
    without a line of its turn gives one of the other kind.
    """
    files = sorted({key.rsplit(":", 1)[0] for kind in pool for key in pool[kind]})
    picks = []
    for index, path in enumerate(files):
        for kind in ((True, False) if index % 2 == 0 else (False, True)):
            lines = [key for key in pool[kind] if key.rsplit(":", 1)[0] == path]
            if lines:
                source = os.path.join(WORK, "random_source_file.bin")
                random_source(f"{seed}:{path}", source)
                name = os.path.basename(path).replace(".", "_")
                picks += [(key, kind) for key in draw(lines, 1, source, name)]
                break
    return picks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="rows to add, half in control logic")
    parser.add_argument("--units", help="comma-separated units to draw from (default: all)")
    parser.add_argument("--files", help="comma-separated RTL files to keep within the units")
    parser.add_argument("--seed", help="seed text (default: derived from the table size)")
    parser.add_argument("--per-file", action="store_true",
                        help="one row from every selected file, control and data in turn")
    args = parser.parse_args()

    existing = []
    if os.path.isfile(TABLE):
        with open(TABLE) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
        if existing and existing[0][0] == "id":
            existing = existing[1:]
    taken = {(row[2], row[3]) for row in existing if len(row) > 3}
    next_id = 1 + max([int(row[0][1:]) for row in existing if re.match(r"^M\d+$", row[0])] or [0])

    chosen_units = args.units.split(",") if args.units else units()
    if not chosen_units:
        sys.exit("draw_mutants: no unit folders under rtl/")
    os.makedirs(WORK, exist_ok=True)
    seed = args.seed or f"qae-mutants-{len(existing)}"
    source = os.path.join(WORK, "random_source.bin")
    random_source(seed, source)

    # Candidate lines of each kind that some operator can change
    pool = {True: [], False: []}
    text_of = {}
    kept_files = set(args.files.split(",")) if args.files else None
    for unit in chosen_units:
        for path, number, text, is_control in candidates(unit):
            if (path, str(number)) in taken or (kept_files and path not in kept_files):
                continue
            if any(operator(text) not in (None, text) for _, operator in OPERATORS):
                key = f"{path}:{number}"
                pool[is_control].append(key)
                text_of[key] = (unit, text)

    if args.per_file:
        picks = draw_per_file(pool, seed)
    else:
        control_count = args.count // 2
        data_count = args.count - control_count
        picks = [(key, True) for key in draw(pool[True], control_count, source, "control")]
        picks += [(key, False) for key in draw(pool[False], data_count, source, "data")]
        if len(picks) < args.count:
            print(f"draw_mutants: only {len(picks)} lines available for {args.count} rows")

    # Operator choice follows the same seed
    rows = []
    for index, (key, is_control) in enumerate(picks):
        unit, text = text_of[key]
        path, number = key.rsplit(":", 1)
        usable = [(name, operator(text)) for name, operator in OPERATORS]
        usable = [(name, new) for name, new in usable if new not in (None, text)]
        digest = hashlib.sha256(f"{seed}:{key}".encode()).digest()
        name, new = usable[digest[0] % len(usable)]
        kind = "control" if is_control else "data"
        rows.append([f"M{next_id + index:03d}", unit, path, number, text.strip(), new.strip(), "-",
                     f"new {kind} {name}", anchor_of(path, int(number), text)])

    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    new_table = not os.path.isfile(TABLE)
    with open(TABLE, "a") as handle:
        if new_table:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    for row in rows:
        print("\t".join(row))
    print(f"draw_mutants: added {len(rows)} rows to {TABLE} (seed {seed})")


if __name__ == "__main__":
    main()
