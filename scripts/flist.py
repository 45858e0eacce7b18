"""Reads .f file lists and the build table, paths relative to the repo root."""

import argparse
import os
import re
import shlex
import sys

DESIGN_UNIT = re.compile(r"^\s*(module|package|interface)\s+(?:(?:automatic|static)\s+)?(\w+)", re.M)
INCLUDE = re.compile(r'`include\s+"([^"]+)"')
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)
IDENTIFIER = re.compile(r"\b[A-Za-z_]\w*\b")


def parse(path, files=None, incdirs=None, defines=None, missing=None):
    """Returns (files, incdirs, defines, missing) of a file list and its nested lists."""
    files = [] if files is None else files
    incdirs = [] if incdirs is None else incdirs
    defines = [] if defines is None else defines
    missing = [] if missing is None else missing
    if not os.path.isfile(path):
        missing.append(path)
        return files, incdirs, defines, missing
    with open(path) as handle:
        tokens = []
        for line in handle:
            line = line.split("//")[0]
            tokens += shlex.split(line)
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F"):
            index += 1
            nested = tokens[index]
            if token == "-F":
                nested = os.path.join(os.path.dirname(path), nested)
            parse(nested, files, incdirs, defines, missing)
        elif token.startswith("+incdir+"):
            incdirs += [part for part in token.split("+")[2:] if part]
        elif token.startswith("+define+"):
            defines += [part for part in token.split("+")[2:] if part]
        elif token.startswith("-I"):
            incdirs.append(token[2:])
        elif token.startswith("-D"):
            defines.append(token[2:])
        elif token.startswith(("-", "+")):
            pass
        else:
            if not os.path.isfile(token):
                missing.append(token)
            files.append(token)
        index += 1
    for incdir in incdirs:
        if not os.path.isdir(incdir) and incdir not in missing:
            missing.append(incdir)
    return files, incdirs, defines, missing


def expand(path):
    """Tokens of a file list with its nested lists read in place, to compare two lists."""
    tokens = []
    with open(path) as handle:
        for line in handle:
            tokens += shlex.split(line.split("//")[0])
    expanded = []
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F") and index + 1 < len(tokens):
            index += 1
            nested = tokens[index]
            if token == "-F":
                nested = os.path.join(os.path.dirname(path), nested)
            expanded += expand(nested) if os.path.isfile(nested) else [token, nested]
        else:
            expanded.append(token)
        index += 1
    return expanded


def builds(path="rtl/builds.txt"):
    """Returns the shipped builds as (name, top, filelist, defines) tuples."""
    table = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if not fields:
                continue
            if len(fields) < 3:
                raise SystemExit(f"{path}: bad line: {line.strip()}")
            defines = []
            for field in fields[3:]:
                if not field.startswith("+define+"):
                    raise SystemExit(f"{path}: {fields[0]}: only +define+ may follow the file list")
                defines += [part for part in field.split("+")[2:] if part]
            table.append((fields[0], fields[1], fields[2], defines))
    return table


def design_sources(path, top, stops=()):
    """Files that the netlist of top is made from: the files of every module, interface
    and package that top reaches, and the files they include.

    A name in the text of a unit counts as a reference, which can only add files. A
    module of stops is a black box, so only the packages it names are followed.
    """
    files, incdirs, _, missing = parse(path)
    if missing:
        raise SystemExit("missing: " + " ".join(missing))
    units = {}
    includes = {}
    for source in files:
        with open(source, errors="replace") as handle:
            text = COMMENT.sub("", handle.read())
        includes[source] = INCLUDE.findall(text)
        found = list(DESIGN_UNIT.finditer(text))
        for index, match in enumerate(found):
            end = found[index + 1].start() if index + 1 < len(found) else len(text)
            words = set(IDENTIFIER.findall(text[match.end():end]))
            units.setdefault(match.group(2), (match.group(1), source, words))
    if top not in units:
        raise SystemExit(f"{top} is not declared in {path}")

    reached = set()
    pending = [top]
    while pending:
        name = pending.pop()
        if name in reached:
            continue
        reached.add(name)
        _, _, words = units[name]
        black_box = name in stops and name != top
        for word in words & units.keys():
            if not black_box or units[word][0] == "package":
                pending.append(word)

    result = {units[name][1] for name in reached}
    pending = sorted(result)
    while pending:
        source = pending.pop()
        for name in includes.get(source, []):
            candidates = [os.path.join(incdir, name) for incdir in incdirs]
            candidates.append(os.path.join(os.path.dirname(source), name))
            header = next((path for path in candidates if os.path.isfile(path)), None)
            if header is None:
                raise SystemExit(f"{source}: include {name} is not found")
            if header not in result:
                result.add(header)
                with open(header, errors="replace") as handle:
                    includes[header] = INCLUDE.findall(COMMENT.sub("", handle.read()))
                pending.append(header)
    return sorted(result)


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description="Source files of a file list")
    parser.add_argument("filelist")
    parser.add_argument("--deps", metavar="TOP",
                        help="print only the files that the netlist of TOP is made from")
    parser.add_argument("--stop", default="", help="black boxes under TOP, separated by spaces")
    args = parser.parse_args()
    if args.deps:
        print(" ".join(design_sources(args.filelist, args.deps, args.stop.split())))
        sys.exit(0)

    # Source files of a list as absolute paths, for the layout flow
    found, _, _, absent = parse(args.filelist)
    if absent:
        raise SystemExit("missing: " + " ".join(absent))
    print(" ".join(os.path.abspath(path) for path in found))
