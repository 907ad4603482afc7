#!/usr/bin/env python3
"""Match the boxes of a parent to its block rows and copy each block's abstract under its box name."""

import argparse
import os
import re
import struct
import sys

LITERAL = re.compile(r"^(\d+)?'([sS])?([bBoOdDhH])([0-9a-fA-F_]+)$")
RADIX = {"b": 2, "o": 8, "d": 10, "h": 16}


def number(text):
    """Return a parameter value as a number where it is one, else as its text."""
    text = text.strip()
    match = LITERAL.match(text)
    if match:
        size, signed, base, digits = match.groups()
        value = int(digits.replace("_", ""), RADIX[base.lower()])
        if signed and size and value >> (int(size) - 1):
            value -= 1 << int(size)
        return value
    for kind in (int, float):
        try:
            return kind(text.replace("_", ""))
        except ValueError:
            pass
    return text


def parameter_set(words):
    """Return NAME=VALUE words as a sorted tuple of names and values."""
    pairs = []
    for word in words:
        name, equals, value = word.partition("=")
        if not equals:
            sys.exit(f"block_names.py: '{word}' is not NAME=VALUE")
        pairs.append((name, number(value)))
    return tuple(sorted(pairs))


def written(top, parameters):
    return " ".join([top] + [f"{name}={value}" for name, value in parameters])


# RENAMING
def rename_lines(source, target, patterns, old, new):
    """Copy a text file, renaming old to new on the lines that the patterns find, once each."""
    counts = [0] * len(patterns)
    with open(source) as text, open(target, "w") as out:
        for line in text:
            for index, pattern in enumerate(patterns):
                if pattern.match(line):
                    line = re.sub(r'(?<![\w$])"?' + re.escape(old) + r'"?(?![\w$])',
                                  lambda found: found.group(0).replace(old, new), line, count=1)
                    counts[index] += 1
                    break
            out.write(line)
    return counts


def rename_lef(source, target, old, new):
    name = re.escape(old)
    counts = rename_lines(source, target, [re.compile(rf"^\s*MACRO\s+{name}\s*$"),
                                           re.compile(rf"^\s*FOREIGN\s+{name}\b"),
                                           re.compile(rf"^\s*END\s+{name}\s*$")], old, new)
    if counts != [1, 1, 1]:
        return f"{source} holds {counts[0]} MACRO, {counts[1]} FOREIGN and {counts[2]} END lines of {old}"
    return None


def rename_liberty(source, target, old, new):
    name = re.escape(old)
    counts = rename_lines(source, target, [re.compile(rf'^\s*library\s*\(\s*"?{name}"?\s*\)'),
                                           re.compile(rf'^\s*cell\s*\(\s*"?{name}"?\s*\)')], old, new)
    if counts != [1, 1]:
        return f"{source} holds {counts[0]} library and {counts[1]} cell groups named {old}"
    return None


def rename_gds(source, target, old, new):
    """Copy a GDSII stream, renaming the structure old and every reference to it."""
    with open(source, "rb") as stream:
        data = stream.read()

    def padded(name):
        raw = name.encode("ascii")
        return raw + b"\0" * (len(raw) % 2)

    old_name, new_name = padded(old), padded(new)
    edits = []
    structures = 0
    position = 0
    while position + 4 <= len(data):
        length, kind = struct.unpack_from(">HH", data, position)
        if length < 4:
            return f"{source} has a record of {length} bytes at byte {position}"
        # STRNAME and SNAME hold a structure name
        if kind in (0x0606, 0x1206) and data[position + 4:position + length] == old_name:
            edits.append((position, length, struct.pack(">HH", 4 + len(new_name), kind) + new_name))
            structures += kind == 0x0606
        position += length
        # ENDLIB
        if kind == 0x0400:
            break
    if structures != 1:
        return f"{source} holds {structures} structures named {old}"
    with open(target, "wb") as out:
        done = 0
        for position, length, record in edits:
            out.write(data[done:position])
            out.write(record)
            done = position + length
        out.write(data[done:])
    return None


# MATCHING
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--boxes", required=True, help="one box a line: NAME MODULE [PARAMETER=VALUE ..]")
    parser.add_argument("--block", action="append", default=[], help="ROW MODULE [PARAMETER=VALUE ..]")
    parser.add_argument("--abstracts", required=True, help="folder of the rows, each with abstract/")
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    boxes = []
    with open(options.boxes) as text:
        for line in text:
            words = line.split()
            if len(words) >= 2:
                boxes.append((words[0], words[1], parameter_set(words[2:])))
            elif words:
                sys.exit(f"block_names.py: no module for box '{line.strip()}' in {options.boxes}")
    rows = []
    for line in options.block:
        words = line.split()
        rows.append((words[0], words[1], parameter_set(words[2:])))

    problems = []
    matches = []
    used = {}
    claimed = set()
    for box, top, parameters in boxes:
        found = [row for row, row_top, row_parameters in rows if (row_top, row_parameters) == (top, parameters)]
        claimed.update(found)
        if not found:
            problems.append(f"box {box} ({written(top, parameters)}) matches no block row")
        elif len(found) > 1:
            problems.append(f"box {box} ({written(top, parameters)}) matches the block rows {' and '.join(found)}")
        else:
            matches.append((box, top, found[0]))
            used.setdefault(found[0], []).append(box)
    for row, top, parameters in rows:
        if row not in claimed:
            problems.append(f"block row {row} ({written(top, parameters)}) matches no box of the reference")
        elif len(used.get(row, [])) > 1:
            problems.append(f"block row {row} matches the boxes {' and '.join(used[row])}")
    if not problems:
        with open(f"{options.out}/map.txt", "w") as out:
            for box, top, row in matches:
                parameters = next(row_parameters for name, _, row_parameters in rows if name == row)
                out.write(f"{box} {row} {written(top, parameters)}\n")
        for box, top, row in matches:
            folder = f"{options.abstracts}/{row}/abstract"
            jobs = [(rename_lef, f"{folder}/{top}.lef", f"{options.out}/{box}.lef"),
                    (rename_gds, f"{folder}/6_final.gds", f"{options.out}/{box}.gds")]
            jobs += [(rename_liberty, f"{folder}/{top}_{corner}.lib", f"{options.out}/{box}_{corner}.lib")
                     for corner in options.corners]
            missing = [source for _, source, _ in jobs if not os.path.isfile(source)]
            if missing:
                problems.append(f"block row {row} has no abstract {' '.join(missing)}")
                continue
            for rename, source, target in jobs:
                problem = rename(source, target, top, box)
                if problem:
                    problems.append(problem)
    if problems:
        print("\n".join(problems))
        return 1

    with open(f"{options.out}/boxes.txt", "w") as out:
        out.write("".join(f"{box}\n" for box, _, _ in matches))
    return 0


if __name__ == "__main__":
    sys.exit(main())
