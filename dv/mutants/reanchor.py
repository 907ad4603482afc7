#!/usr/bin/env python3
"""Move the line anchors of the mutant table and the coverage lists to where their statements stand now.

Statements are matched by their code with all whitespace removed, so a re-wrap or a realignment by the
formatter is followed. A text that occurs several times in a file is told apart by its rank among those
occurrences in the base revision, where the anchors held. A row whose text is gone from every RTL file
retires to the retired list. Anything else that cannot be placed stops the script before it writes a file.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

RTL_GLOBS = ("rtl/*.sv", "rtl/macros/*.sv")
RETIRED_HEADER = "# Rows that left the mutant table because their line was rewritten. They are not run."


class PlaceError(Exception):
    pass


def code_of(line):
    return line.split("//", 1)[0].rstrip()


def squeeze(text):
    return re.sub(r"\s+", "", text)


# SOURCE STREAMS
class Stream:
    """The code of a file without whitespace or comments, with the line and column of every character."""

    def __init__(self, lines):
        self.lines = lines
        chars, where = [], []
        for number, line in enumerate(lines):
            for column, char in enumerate(code_of(line)):
                if not char.isspace():
                    chars.append(char)
                    where.append((number, column))
        self.text = "".join(chars)
        self.where = where

    def hits(self, needle):
        found, start = [], self.text.find(needle)
        while needle and start >= 0:
            found.append(start)
            start = self.text.find(needle, start + 1)
        return found

    def index_at(self, number, column):
        for index, place in enumerate(self.where):
            if place >= (number, column):
                return index
        return len(self.where)


class Sources:
    def __init__(self, base):
        self.base = base
        self.current = {}
        self.old = {}

    def now(self, path):
        if path not in self.current:
            file = Path(path)
            self.current[path] = Stream(file.read_text().splitlines()) if file.exists() else None
        return self.current[path]

    def then(self, path):
        if path not in self.old:
            result = subprocess.run(["git", "show", f"{self.base}:{path}"], capture_output=True, text=True)
            self.old[path] = Stream(result.stdout.splitlines()) if result.returncode == 0 else None
        return self.old[path]

    def rtl_files(self):
        return sorted({str(path) for pattern in RTL_GLOBS for path in Path(".").glob(pattern)})


def rank_in_base(sources, path, needle, number, column):
    """Rank and count of the occurrence of needle that starts at (number, column) of the base file."""
    stream = sources.then(path)
    if stream is None:
        return None
    hits = stream.hits(needle)
    start = stream.index_at(number, column)
    if start not in hits:
        return None
    return hits.index(start), len(hits)


def locate(sources, path, needle, rank):
    """File and stream index of needle now, from its rank in the base revision when it occurs more than once."""
    stream = sources.now(path)
    hits = stream.hits(needle) if stream else []
    if rank and len(hits) == rank[1]:
        return path, hits[rank[0]]
    if len(hits) == 1 and (rank is None or rank[1] == 1):
        return path, hits[0]
    if hits:
        counted = f", {rank[1]} in the base revision" if rank else ""
        raise PlaceError(f"text occurs {len(hits)} times in {path}{counted}")

    # The statement left its file, so it must now occur exactly once among the RTL files.
    elsewhere = [(other, hit) for other in sources.rtl_files() if other != path
                 for hit in sources.now(other).hits(needle)]
    if len(elsewhere) == 1:
        return elsewhere[0]
    if elsewhere:
        raise PlaceError(f"text left {path} and occurs {len(elsewhere)} times in other RTL files")
    return None


# MUTANT ROWS
def edit_span(old, new):
    """Start and end in old, and the replacement, of the single edit that turns old into new."""
    prefix = 0
    while prefix < min(len(old), len(new)) and old[prefix] == new[prefix]:
        prefix += 1
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    return prefix, len(old) - suffix, new[prefix:len(new) - suffix]


def rebuild(segment, offset, start, end, insert):
    """Apply the edit to segment, whose first code character is character offset of the squeezed old text."""
    out, count, placed = [], offset, False
    for char in segment:
        if char.isspace():
            if not (start < count < end):
                out.append(char)
            continue
        if count == start and not placed and start < end:
            out.append(insert)
            placed = True
        if not (start <= count < end):
            out.append(char)
        count += 1
        if start == end and count == start and not placed:
            out.append(insert)
            placed = True
    if not placed:
        raise PlaceError("the edit falls outside the anchored line")
    return "".join(out)


def rank_on_line(sources, stream, path, number, old, needle):
    column = code_of(stream.lines[number]).find(old) + len(old) - len(old.lstrip())
    hits = stream.hits(needle)
    start = stream.index_at(number, column)
    return (hits.index(start), len(hits)) if start in hits else None


def place_row(sources, row):
    path, number, old, new = row["file"], int(row["line"]) - 1, row["old"], row["new"]
    needle = squeeze(old)
    start, end, insert = edit_span(needle, squeeze(new))
    if start == end and not insert:
        raise PlaceError("old and new texts do not differ")
    rank = None
    base = sources.then(path)
    if base and number < len(base.lines) and old in code_of(base.lines[number]):
        rank = rank_on_line(sources, base, path, number, old, needle)

    # A row stays where its text still stands, unless that is another occurrence of the same text.
    stream = sources.now(path)
    if stream and number < len(stream.lines) and old in code_of(stream.lines[number]):
        if rank is None or rank_on_line(sources, stream, path, number, old, needle) == rank:
            return row, "kept"
    found = locate(sources, path, needle, rank)
    if found is None:
        return row, "gone"

    # The anchor is the line that holds the edit, and the old text is the statement's part on that line.
    path, hit = found
    stream = sources.now(path)
    edit_at = hit + (start if start < end else max(start - 1, 0))
    line = stream.where[edit_at][0]
    indices = [index for index in range(hit, hit + len(needle)) if stream.where[index][0] == line]
    first, last = indices[0], indices[-1]
    text = code_of(stream.lines[line])
    segment = text[stream.where[first][1]:stream.where[last][1] + 1]
    if text.find(segment) != stream.where[first][1]:
        segment = text.strip()
        first = stream.index_at(line, len(text) - len(text.lstrip()))
    changed = rebuild(segment, first - hit, start, end, insert)
    moved = dict(row, file=path, line=str(line + 1), old=segment, new=changed)
    return moved, "moved" if (path, line + 1) != (row["file"], number + 1) or segment != old else "kept"


def read_tsv(path):
    lines = Path(path).read_text().splitlines()
    comments = [line for line in lines if line.startswith("#")]
    body = [line for line in lines if line and not line.startswith("#")]
    columns = body[0].split("\t")
    return comments, columns, [dict(zip(columns, line.split("\t"))) for line in body[1:]]


def write_tsv(path, comments, columns, rows):
    text = comments + ["\t".join(columns)] + ["\t".join(row[name] for name in columns) for row in rows]
    Path(path).write_text("\n".join(text) + "\n")


# COVERAGE LISTS
def place_lines(sources, path, first, last):
    """New first and last line of the code that lines first to last of path held in the base revision."""
    stream = sources.now(path)
    if stream is None:
        raise PlaceError(f"{path} does not exist")
    base = sources.then(path) or stream
    held = [code_of(line) for line in base.lines[first - 1:last]]
    needle = squeeze("".join(held))
    if not needle:
        raise PlaceError(f"{path}:{first}-{last} holds no code in the base revision")
    if squeeze("".join(code_of(line) for line in stream.lines[first - 1:last])) == needle:
        return first, last
    column = next(len(line) - len(line.lstrip()) for line in held if line.strip())
    number = first - 1 + next(index for index, line in enumerate(held) if line.strip())
    rank = rank_in_base(sources, path, needle, number, column) if sources.then(path) else None
    found = locate(sources, path, needle, rank)
    if found is None or found[0] != path:
        raise PlaceError(f"the code of {path}:{first}-{last} is no longer in that file")
    hit = found[1]
    return stream.where[hit][0] + 1, stream.where[hit + len(needle) - 1][0] + 1


def move_exclusions(sources, path, problems):
    lines = Path(path).read_text().splitlines()
    out, moved = [], 0
    for number, text in enumerate(lines, start=1):
        parts = text.split(None, 2)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", parts[1]) if len(parts) == 3 and not text.startswith("#") else None
        if not match:
            out.append(text)
            continue
        first, last = int(match.group(1)), int(match.group(2) or match.group(1))
        try:
            new_first, new_last = place_lines(sources, parts[0], first, last)
        except PlaceError as error:
            problems.append(f"{path}:{number}: {error}")
            out.append(text)
            continue
        span = str(new_first) if new_first == new_last and not match.group(2) else f"{new_first}-{new_last}"
        moved += span != parts[1]
        out.append(text.replace(f"{parts[0]} {parts[1]}", f"{parts[0]} {span}", 1))
    return out, moved


def move_known_misses(sources, path, problems):
    lines = Path(path).read_text().splitlines()
    out, moved = [], 0
    for number, text in enumerate(lines, start=1):
        match = re.match(r"^(\S+):(\d+)(\s.*)$", text)
        if not match or text.startswith("#"):
            out.append(text)
            continue
        line = int(match.group(2))
        try:
            new_line, _ = place_lines(sources, match.group(1), line, line)
        except PlaceError as error:
            problems.append(f"{path}:{number}: {error}")
            out.append(text)
            continue
        moved += new_line != line
        out.append(f"{match.group(1)}:{new_line}{match.group(3)}")
    return out, moved


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--base", default="HEAD", help="git revision at which every anchor held")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--retired", default="dv/mutants/retired.tsv")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--known-misses", default="dv/coverage/known_misses.txt")
    parser.add_argument("--check", action="store_true", help="change no file, and fail if an anchor must move")
    args = parser.parse_args()
    sources = Sources(args.base)
    problems = []

    comments, columns, rows = read_tsv(args.table)
    kept, gone, moved = [], [], []
    for row in rows:
        try:
            placed, outcome = place_row(sources, row)
        except PlaceError as error:
            problems.append(f"{row['id']} {row['file']}:{row['line']}: {error}")
            kept.append(row)
            continue
        if outcome == "gone":
            gone.append(row)
            continue
        if outcome == "moved":
            moved.append(f"{row['id']} {row['file']}:{row['line']} -> {placed['file']}:{placed['line']}")
        kept.append(placed)

    exclusions, excluded_moves = move_exclusions(sources, args.exclusions, problems)
    misses, miss_moves = move_known_misses(sources, args.known_misses, problems)

    for line in moved:
        print(f"moved {line}")
    for row in gone:
        print(f"retired {row['id']} {row['file']}:{row['line']}: text gone from every RTL file")
    print(f"{len(moved)} rows moved, {len(gone)} retired, {len(kept)} live; "
          f"{excluded_moves} exclusions and {miss_moves} known misses moved")
    if problems:
        for problem in problems:
            print(f"cannot place {problem}", file=sys.stderr)
        print("no file was changed", file=sys.stderr)
        return 1
    if args.check:
        if moved or gone or excluded_moves or miss_moves:
            print("anchors are stale: run dv/mutants/reanchor.py", file=sys.stderr)
            return 1
        return 0

    write_tsv(args.table, comments, columns, kept)
    if gone:
        retired = Path(args.retired)
        old = retired.read_text().splitlines() if retired.exists() else [
            RETIRED_HEADER, "\t".join(columns + ["reason"])]
        retired.write_text("\n".join(old + ["\t".join(row[name] for name in columns) + "\tline gone"
                                            for row in gone]) + "\n")
    Path(args.exclusions).write_text("\n".join(exclusions) + "\n")
    Path(args.known_misses).write_text("\n".join(misses) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
