#!/usr/bin/env python3

import argparse
import fnmatch
import re
import sys
from collections import OrderedDict

RECORD = re.compile(r"^C '([^']*)' (\d+)$")
HEADER = "# SystemC::Coverage-3"
KINDS = ("line", "branch")


class ReportError(Exception):
    pass


# DATA FILES
def read_points(path):
    """Return a list of (fields, count) from one coverage data file, failing on any line it cannot parse."""
    points = []
    try:
        with open(path, encoding="utf-8", errors="strict") as stream:
            lines = stream.read().splitlines()
    except (OSError, UnicodeDecodeError) as error:
        raise ReportError(f"cannot read {path}: {error}")
    if not lines or lines[0] != HEADER:
        raise ReportError(f"{path}: first line is not '{HEADER}'")
    for number, text in enumerate(lines[1:], start=2):
        match = RECORD.match(text)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {text[:120]!r}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, separator, value = item.partition("\x02")
            if not separator:
                raise ReportError(f"{path}:{number}: field without a value: {item!r}")
            fields[key] = value
        for key in ("f", "l", "t", "h"):
            if key not in fields:
                raise ReportError(f"{path}:{number}: point has no '{key}' field")
        if not fields["l"].isdigit():
            raise ReportError(f"{path}:{number}: line number {fields['l']!r}")
        points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError(f"{path}: no coverage points")
    return points


def source_key(fields):
    return (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))


def merge_by_source(points, into):
    for fields, count in points:
        key = source_key(fields)
        into[key] = into.get(key, 0) + count


# EXCLUSIONS
def read_exclusions(path):
    """Each line is FILE LINES KIND REASON, with LINES as N or N-M and KIND line, branch, user or user:INSTANCE."""
    rules = []
    with open(path, encoding="utf-8") as stream:
        for number, text in enumerate(stream, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 3)
            if len(parts) < 4:
                raise ReportError(f"{path}:{number}: an exclusion needs a file, lines, a kind and a reason")
            file_name, lines, kind, reason = parts
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
            if not match:
                raise ReportError(f"{path}:{number}: lines must be N or N-M, not {lines!r}")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            kind, _, instance = kind.partition(":")
            if kind not in KINDS + ("user",) or (instance and kind != "user"):
                raise ReportError(f"{path}:{number}: kind must be line, branch, user or user:INSTANCE, not {kind!r}")
            if len(reason.split()) < 4:
                raise ReportError(f"{path}:{number}: the reason is too short to explain the exclusion")
            rules.append({"where": f"{path}:{number}", "file": file_name, "first": first, "last": last,
                          "kind": kind, "instance": instance or "*", "reason": reason, "points": 0, "hit": 0})
    return rules


def read_known_misses(path):
    """Each line is FILE:LINE INSTANCE REASON: a cover point that no test reaches yet, reported without failing."""
    misses = []
    if not path:
        return misses
    with open(path, encoding="utf-8") as stream:
        for number, text in enumerate(stream, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or not re.fullmatch(r"\S+:\d+", parts[0]):
                raise ReportError(f"{path}:{number}: a known miss needs FILE:LINE, an instance and a reason")
            if len(parts[2].split()) < 4:
                raise ReportError(f"{path}:{number}: the reason is too short to explain the miss")
            file_name, line = parts[0].rsplit(":", 1)
            misses.append({"where": f"{path}:{number}", "file": file_name, "line": int(line), "instance": parts[1],
                           "points": 0, "hit": 0})
    return misses


def excluded(rules, file_name, line, kind, hierarchy=""):
    for rule in rules:
        if rule["file"] == file_name and rule["kind"] == kind and rule["first"] <= line <= rule["last"] \
                and fnmatch.fnmatchcase(hierarchy, rule["instance"]):
            return rule
    return None


# TOTALS
def tally(counts, design_files, rules, record_rules):
    """Per-file [covered, total] of each kind over the design files, after exclusions."""
    per_file = OrderedDict((name, {kind: [0, 0] for kind in KINDS}) for name in design_files)
    holes = []
    for (file_name, line, column, kind, comment), count in sorted(counts.items()):
        if file_name not in per_file or kind not in KINDS:
            continue
        rule = excluded(rules, file_name, line, kind)
        if rule:
            if record_rules:
                rule["points"] += 1
                rule["hit"] += count > 0
            continue
        per_file[file_name][kind][1] += 1
        if count > 0:
            per_file[file_name][kind][0] += 1
        else:
            holes.append((file_name, line, kind, comment))
    total = {kind: [sum(entry[kind][0] for entry in per_file.values()),
                    sum(entry[kind][1] for entry in per_file.values())] for kind in KINDS}
    return per_file, total, holes


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def cell(pair):
    if pair[1] == 0:
        return "-"
    return f"{percent(*pair):5.1f} % ({pair[0]}/{pair[1]})"


def table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(header[i]).ljust(widths[i]) for i in range(len(header))).rstrip(), rule]
    lines += ["  ".join(str(row[i]).ljust(widths[i]) for i in range(len(header))).rstrip() for row in rows]
    lines.append(rule)
    return lines


# DESIGN FILES
def read_file_list(path):
    names = []
    with open(path, encoding="utf-8") as stream:
        for text in stream:
            text = text.strip()
            if text and not text.startswith(("#", "//", "+", "-")):
                names.append(text)
    if not names:
        raise ReportError(f"{path}: no files")
    return names


def main():
    parser = argparse.ArgumentParser(description="Tabulate line, branch and cover point counts of the design.")
    parser.add_argument("--group", action="append", required=True, metavar="NAME=DATA",
                        help="merged data of one group of runs (a build, or the unit tests)")
    parser.add_argument("--design", required=True, help="file list of the design")
    parser.add_argument("--skip", default="", help="glob of design files left out of the totals")
    parser.add_argument("--cover-files", required=True, help="globs of the files whose cover points must be hit")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-misses", default="", help="cover points known to be missed, each with its reason")
    parser.add_argument("--line-min", type=float, required=True)
    parser.add_argument("--branch-min", type=float, required=True)
    parser.add_argument("--out", required=True, help="the report")
    parser.add_argument("--holes", required=True, help="every point left at zero, one a line")
    parser.add_argument("--partial", action="store_true",
                        help="print the figures of a subset of the runs without holding them to the targets")
    args = parser.parse_args()

    failures = []
    report = []
    try:
        design_files = [name for name in read_file_list(args.design)
                        if not (args.skip and fnmatch.fnmatch(name, args.skip))]
        rules = read_exclusions(args.exclusions)
        known_misses = read_known_misses(args.known_misses)
        groups = OrderedDict()
        for item in args.group:
            name, separator, path = item.partition("=")
            if not separator or not name or not path:
                raise ReportError(f"--group takes NAME=DATA, not {item!r}")
            groups[name] = read_points(path)
    except ReportError as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1

    # PER GROUP AND TOTAL
    total_counts = {}
    group_rows = []
    for name, points in groups.items():
        counts = {}
        merge_by_source(points, counts)
        merge_by_source(points, total_counts)
        _, group_total, _ = tally(counts, design_files, rules, record_rules=False)
        group_rows.append([name, cell(group_total["line"]), cell(group_total["branch"])])
    per_file, total, holes = tally(total_counts, design_files, rules, record_rules=True)
    group_rows.append(["total", cell(total["line"]), cell(total["branch"])])

    report.append("RTL coverage by group of runs")
    report.append("")
    report += table(["Runs", "Lines", "Branches"], group_rows)
    report.append("")

    file_rows = []
    for name, entry in per_file.items():
        if entry["line"][1] or entry["branch"][1]:
            file_rows.append([name, cell(entry["line"]), cell(entry["branch"])])
    unseen = [name for name, entry in per_file.items() if not (entry["line"][1] or entry["branch"][1])]
    report.append("RTL coverage by file, all runs")
    report.append("")
    report += table(["File", "Lines", "Branches"], file_rows)
    report.append("")
    if unseen:
        report.append("Files without line or branch points: " + ", ".join(unseen))
        report.append("")

    # COVER POINTS
    cover_globs = args.cover_files.split()
    cover = OrderedDict()
    for points in groups.values():
        for fields, count in points:
            if fields["t"] not in ("user", "covergroup"):
                continue
            if not any(fnmatch.fnmatch(fields["f"], pattern) for pattern in cover_globs):
                continue
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["h"])
            cover[key] = cover.get(key, 0) + count
    cover_rows = []
    missed = 0
    waived = 0
    known = 0
    for (file_name, line, _, hierarchy), count in sorted(cover.items()):
        rule = excluded(rules, file_name, line, "user", hierarchy)
        miss = next((entry for entry in known_misses if entry["file"] == file_name and entry["line"] == line
                     and fnmatch.fnmatchcase(hierarchy, entry["instance"])), None)
        status = ""
        if miss and not rule:
            miss["points"] += 1
            miss["hit"] += count > 0
        if rule:
            rule["points"] += 1
            rule["hit"] += count > 0
            status = "excluded"
            waived += 1
        elif count == 0 and miss:
            status = "known miss"
            known += 1
        elif count == 0:
            status = "MISSED"
            missed += 1
        cover_rows.append([f"{file_name}:{line}", hierarchy, count, status])
    report.append("Cover points, all runs")
    report.append("")
    if cover_rows:
        report += table(["Source", "Instance or bin", "Count", "Status"], cover_rows)
    report.append("")
    if not cover_rows:
        failures.append("no cover points found in " + args.cover_files)
    if missed:
        failures.append(f"{missed} cover points never hit")
    for entry in known_misses:
        if entry["points"] == 0 and not args.partial:
            failures.append(f"{entry['where']} matches no cover point (stale known miss)")
        if entry["hit"]:
            failures.append(f"{entry['where']} lists a cover point that was hit, so it is no longer a miss")

    # EXCLUSIONS
    exclusion_rows = []
    for rule in rules:
        kind = rule["kind"] if rule["instance"] == "*" else f"{rule['kind']}:{rule['instance']}"
        exclusion_rows.append([f"{rule['file']}:{rule['first']}-{rule['last']}", kind, rule["points"], rule["hit"]])
        if rule["points"] == 0 and not args.partial:
            failures.append(f"{rule['where']} excludes no point (stale exclusion)")
        if rule["hit"]:
            failures.append(f"{rule['where']} excludes {rule['hit']} points that were hit, so its reason is wrong")
    report.append("Exclusions")
    report.append("")
    if exclusion_rows:
        report += table(["Lines", "Kind", "Points", "Hit anyway"], exclusion_rows)
    else:
        report.append("None.")
    report.append("")

    # TARGETS
    if total["line"][1] == 0 or total["branch"][1] == 0:
        failures.append("no line or branch points of the design in the data")
    if percent(*total["line"]) < args.line_min:
        failures.append(f"lines {percent(*total['line']):.1f} % below {args.line_min:g} %")
    if percent(*total["branch"]) < args.branch_min:
        failures.append(f"branches {percent(*total['branch']):.1f} % below {args.branch_min:g} %")

    with open(args.holes, "w", encoding="utf-8") as stream:
        for file_name, line, kind, comment in holes:
            stream.write(f"{file_name}:{line} {kind} {comment}\n")
    with open(args.out, "w", encoding="utf-8") as stream:
        stream.write("\n".join(report) + "\n")

    for row in group_rows:
        print(f"coverage {row[0]}: lines {row[1]}, branches {row[2]}")
    print(f"coverage: {len(cover_rows) - missed - waived - known} of {len(cover_rows) - waived} cover points hit, "
          f"{waived} excluded, {known} known misses")
    print(f"coverage: {len(holes)} line and branch points at zero, listed in {args.holes}")
    if args.partial:
        for failure in failures:
            print(f"coverage: not checked in a partial report: {failure}")
        return 0
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
