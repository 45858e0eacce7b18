"""Reads .f file lists and the build table, paths relative to the repo root."""

import os
import shlex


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


if __name__ == "__main__":
    import sys

    # Source files of a list as absolute paths, for the layout flow
    found, _, _, absent = parse(sys.argv[1])
    if absent:
        raise SystemExit("missing: " + " ".join(absent))
    print(" ".join(os.path.abspath(path) for path in found))
