#!/usr/bin/env python3
"""Move the line anchors of the mutant table and the coverage lists to where their code stands now.

Code is compared without comments and whitespace, so a re-wrapped or realigned statement is followed.
A text that occurs several times in a file keeps its rank among the occurrences it had at the base
revision. A reference that cannot be placed, a mutant row whose text is gone from every RTL file
included, stops the script before it writes a file.
"""

import argparse
import bisect
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
EXCLUSIONS = Path("dv/coverage/exclusions.txt")
KNOWN_MISSES = Path("dv/coverage/known_misses.txt")
EXCLUSION = r"(?P<path>\S+)(?P<sep>\s+)(?P<first>\d+)(?:-(?P<last>\d+))?(?P<rest>\s.*)"
KNOWN_MISS = r"(?P<path>[^\s:]+)(?P<sep>:)(?P<first>\d+)(?P<rest>\s.*)"


class PlaceError(Exception):
    pass


def code_of(line):
    return line.split("//", 1)[0].rstrip()


def squeeze(text):
    return re.sub(r"\s+", "", text)


class Stream:
    """The code characters of a file without comments or whitespace, each with its line and column."""

    def __init__(self, text):
        self.lines = text.splitlines()
        self.where = [(number, column) for number, line in enumerate(self.lines)
                      for column, char in enumerate(code_of(line)) if not char.isspace()]
        self.text = "".join(self.lines[number][column] for number, column in self.where)

    def hits(self, needle):
        return [match.start() for match in re.finditer(f"(?={re.escape(needle)})", self.text)] if needle else []

    def index(self, number, column=0):
        return bisect.bisect_left(self.where, (number, column))

    def start_of(self, number, old):
        """Index of the first code character of old on line number, if the line holds old."""
        code = code_of(self.lines[number]) if number < len(self.lines) else ""
        if old not in code:
            return None
        return self.index(number, code.find(old) + len(old) - len(old.lstrip()))


class Tree:
    def __init__(self, base):
        self.base = base
        self.streams = {}

    def files(self, path):
        """Streams of path now and at the base revision, or None where it does not exist."""
        if path not in self.streams:
            shown = subprocess.run(["git", "show", f"{self.base}:{path}"], capture_output=True, text=True)
            self.streams[path] = (Stream(Path(path).read_text()) if Path(path).exists() else None,
                                  Stream(shown.stdout) if shown.returncode == 0 else None)
        return self.streams[path]

    def find(self, path, needle, base_index):
        """Index of needle in path now, by its rank at the base revision when it occurs more than once."""
        now, then = self.files(path)
        hits = now.hits(needle) if now else []
        before = then.hits(needle) if then and base_index is not None else []
        if base_index not in before:
            before = []
        if before and len(before) == len(hits):
            return hits[before.index(base_index)]
        if len(hits) == 1 and len(before) <= 1:
            return hits[0]
        if hits:
            counted = f", {len(before)} at the base" if before else ""
            raise PlaceError(f"text occurs {len(hits)} times in {path}{counted}")
        return None


def place_row(tree, row):
    path, number, old = row["file"], int(row["line"]) - 1, row["old"]
    needle, new = squeeze(old), squeeze(row["new"])
    if needle == new:
        raise PlaceError("old and new texts do not differ")

    # The edit replaces needle[start:end] by insert.
    start, keep, shorter = 0, 0, min(len(needle), len(new))
    while start < shorter and needle[start] == new[start]:
        start += 1
    while keep < shorter - start and needle[-1 - keep] == new[-1 - keep]:
        keep += 1
    end, insert = len(needle) - keep, new[start:len(new) - keep]

    # A row stays where its text still stands, unless that is another occurrence of the same text.
    now, then = tree.files(path)
    base_index = then.start_of(number, old) if then else None
    now_index = now.start_of(number, old) if now else None
    if now_index is not None and (base_index is None or tree.find(path, needle, base_index) == now_index):
        return row, "kept"
    # A row whose text is gone is placed by hand on the line that now does its job, so it is never dropped.
    hit = tree.find(path, needle, base_index)
    if hit is None:
        others = [other for other in map(str, sorted(Path("rtl").rglob("*.sv"))) if other != path]
        if any(tree.files(other)[0].hits(needle) for other in others):
            raise PlaceError(f"text left {path} for another RTL file")
        raise PlaceError("text gone from every RTL file, place the row by hand")

    # The anchor is the line that holds the edit, and the old text is the statement's part on that line.
    where = now.where[hit:hit + len(needle)]
    line = where[start if start < end else max(start - 1, 0)][0]
    if start < end and where[end - 1][0] != line:
        raise PlaceError("the edit spans a line break")
    code = code_of(now.lines[line])
    columns = [column for at, column in where if at == line]
    low, high = columns[0], columns[-1] + 1
    if start < end:
        cut = (where[start][1], where[end - 1][1] + 1)
    elif start:
        cut = (where[start - 1][1] + 1,) * 2
    else:
        cut = (where[0][1],) * 2
    if code.find(code[low:high]) != low:
        low, high = len(code) - len(code.lstrip()), len(code)
    placed = dict(row, line=str(line + 1), old=code[low:high], new=code[low:cut[0]] + insert + code[cut[1]:high])
    return placed, "kept" if (placed["line"], placed["old"]) == (row["line"], old) else "moved"


def place_lines(tree, path, first, last):
    """Lines that now hold the code that lines first to last of path held at the base revision."""
    now, then = tree.files(path)
    if now is None:
        raise PlaceError(f"{path} does not exist")
    needle = squeeze("".join(code_of(line) for line in (then or now).lines[first - 1:last]))
    if not needle:
        raise PlaceError(f"{path}:{first}-{last} holds no code at the base")
    if squeeze("".join(code_of(line) for line in now.lines[first - 1:last])) == needle:
        return first, last
    hit = tree.find(path, needle, then.index(first - 1) if then else None)
    if hit is None:
        raise PlaceError(f"the code of {path}:{first}-{last} is no longer in that file")
    return now.where[hit][0] + 1, now.where[hit + len(needle) - 1][0] + 1


def move_references(tree, listing, pattern, problems):
    out, moved = [], 0
    for number, text in enumerate(listing.read_text().splitlines(), start=1):
        match = None if text.startswith("#") else re.fullmatch(pattern, text)
        if not match:
            out.append(text)
            continue
        first, last = match["first"], match.groupdict().get("last")
        try:
            new_first, new_last = place_lines(tree, match["path"], int(first), int(last or first))
        except PlaceError as error:
            problems.append(f"{listing}:{number}: {error}")
            out.append(text)
            continue
        ranged = "last" in match.groupdict()
        span = f"{new_first}-{new_last}" if ranged and (last or new_last != new_first) else str(new_first)
        moved += span != (f"{first}-{last}" if last else first)
        out.append(f"{match['path']}{match['sep']}{span}{match['rest']}")
    return out, moved


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--base", default="HEAD", help="git revision at which every anchor held")
    parser.add_argument("--check", action="store_true", help="change no file, and fail if an anchor must move")
    args = parser.parse_args(argv)
    tree = Tree(args.base)
    problems, kept, moved = [], [], []

    lines = TABLE.read_text().splitlines()
    comments = [line for line in lines if line.startswith("#")]
    body = [line.split("\t") for line in lines if line and not line.startswith("#")]
    columns = body[0]
    for row in (dict(zip(columns, fields)) for fields in body[1:]):
        try:
            placed, outcome = place_row(tree, row)
        except PlaceError as error:
            problems.append(f"{row['id']} {row['file']}:{row['line']}: {error}, old text: {row['old']}")
            placed, outcome = row, "kept"
        if outcome == "moved":
            moved.append(row)
            print(f"moved {row['id']} {row['file']}:{row['line']} -> {placed['line']}")
        kept.append(placed)
    exclusions, excluded_moves = move_references(tree, EXCLUSIONS, EXCLUSION, problems)
    misses, miss_moves = move_references(tree, KNOWN_MISSES, KNOWN_MISS, problems)
    print(f"{len(moved)} rows moved, {len(kept)} live, "
          f"{excluded_moves} exclusions and {miss_moves} known misses moved")

    for problem in problems:
        print(f"cannot place {problem}", file=sys.stderr)
    if problems:
        print("no file was changed", file=sys.stderr)
        return 1
    if args.check:
        if moved or excluded_moves or miss_moves:
            print("anchors are stale: run make reanchor", file=sys.stderr)
            return 1
        return 0

    table = comments + ["\t".join(columns)] + ["\t".join(row[name] for name in columns) for row in kept]
    TABLE.write_text("\n".join(table) + "\n")
    EXCLUSIONS.write_text("\n".join(exclusions) + "\n")
    KNOWN_MISSES.write_text("\n".join(misses) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
