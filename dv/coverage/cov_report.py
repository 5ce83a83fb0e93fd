#!/usr/bin/env python3
"""Summarize merged Verilator line and branch coverage of the RTL."""

import argparse
import collections
import pathlib
import re
import sys

POINT = re.compile(r"^C '(?P<key>[^']*)' (?P<count>\d+)$")
TERNARY = {"cond_then", "cond_else"}
ARMS = {"if", "elsif", "else", "case"}
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)
MODULE = re.compile(r"^\s*module\b", re.MULTILINE)
RTL_COVER = re.compile(r"`LRS_COVER\(\s*(\w+)")
BOUND_COVER = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
PROCEDURAL = re.compile(r"\b(always\w*|initial|function|task)\b|\?")

Point = collections.namedtuple("Point", "file line column comment kind lines")


def fail(message):
    print(f"coverage: FAIL {message}")
    sys.exit(1)


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return frozenset(lines)


def read_points(path):
    """Counts per source point, summed over instances, parameter sets and runs."""
    counts = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                fail(f"{path}:{number} is not a coverage point: {text[:80]}")
            fields = {}
            for item in match["key"].split("\x01"):
                if item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            for name in ("f", "l", "t", "o"):
                if name not in fields:
                    fail(f"{path}:{number} has no '{name}' field")
            if "S" in fields:
                spanned = parse_lines(fields["S"])
            else:
                spanned = frozenset()
            point = Point(fields["f"], int(fields["l"]), fields.get("n", ""), fields["o"],
                          fields["t"], spanned)
            counts[point] += int(match["count"])
    return counts


def read_exclusions(path):
    """Entries of FILE | LINE TEXT | REASON. The text '*' takes the whole file, and a text that
    starts with `ifdef or `ifndef takes everything up to its `endif."""
    entries = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 3 or not all(parts):
            fail(f"{path}:{number} needs file | line text | reason")
        entries.append({"where": f"{path}:{number}", "file": parts[0], "text": parts[1],
                        "reason": parts[2], "points": 0, "ranges": [], "lines": set()})
    return entries


def find_ranges(entry, source):
    if entry["text"] == "*":
        return [(1, len(source))]
    ranges = []
    for number, text in enumerate(source, 1):
        if text.strip() != entry["text"]:
            continue
        if not text.strip().startswith(("`ifdef", "`ifndef")):
            ranges.append((number, number))
            continue
        depth = 0
        for last in range(number, len(source) + 1):
            directive = source[last - 1].strip()
            if directive.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif directive.startswith("`endif"):
                depth -= 1
                if depth == 0:
                    ranges.append((number, last))
                    break
        else:
            fail(f"{entry['where']} has no `endif in {entry['file']}")
    return ranges


def excluded(point, entries):
    for entry in entries:
        if entry["file"] == point.file and any(first <= point.line <= last for first, last in entry["ranges"]):
            return entry
    return None


def declared_covers(rtl, bound):
    """Cover point names written in the RTL and in the bound files, so that a point whose code was
    never built (a bind whose target is gone, for example) fails instead of dropping out."""
    names = set()
    for path in sorted(pathlib.Path(rtl).rglob("*.sv*")):
        names.update(RTL_COVER.findall(COMMENT.sub("", path.read_text())))
    if bound:
        for path in sorted(pathlib.Path(bound).glob("*.sv")):
            names.update(BOUND_COVER.findall(COMMENT.sub("", path.read_text())))
    return names


def check_runs(files):
    """Every run must have left its coverage file. A known-issue run that failed leaves a marker in
    its folder instead, and is left out."""
    kept = []
    missing = []
    left_out = []
    for name in files:
        data = pathlib.Path(name)
        if data.is_file() and data.stat().st_size > 0:
            kept.append(name)
        elif (data.parent / "known-issue-failed").exists():
            left_out.append(data.parent.name)
        else:
            missing.append(name)
    if missing:
        fail("no coverage file " + ", ".join(missing))
    return kept, left_out


def is_arm(point):
    """Verilator types only two-way if/else and ?: arms as branches. Arms of longer if/else-if
    chains and case items come out as line points, and we count them as branches as well."""
    return point.kind == "branch" or (point.kind == "line" and point.comment in ARMS)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown(hit, total):
    return f"{percent(hit, total):.1f}" if total else "-"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", nargs="+", help="coverage file of every run")
    parser.add_argument("--check-only", action="store_true", help="only list the files to merge")
    parser.add_argument("--merged")
    parser.add_argument("--exclusions")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--covers", help="folder of cover points bound in for the coverage builds")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--summary")
    parser.add_argument("--missed")
    args = parser.parse_args()

    kept, left_out = check_runs(args.data)
    if args.check_only:
        print("\n".join(kept))
        return 0
    for option in ("merged", "exclusions", "summary", "missed"):
        if getattr(args, option) is None:
            parser.error(f"--{option} is needed for the summary")

    rtl = args.rtl.rstrip("/") + "/"
    counts = read_points(args.merged)
    points = {point: count for point, count in counts.items() if point.file.startswith(rtl)}
    bound = args.covers.rstrip("/") + "/" if args.covers else None
    bound_covers = collections.Counter()
    for point, count in counts.items():
        if bound and point.file.startswith(bound) and point.kind == "user":
            bound_covers[(point.comment, point.file, point.line)] += count
    if not points:
        fail(f"{args.merged} holds no point under {rtl}")

    unknown = sorted({point.kind for point in points} - {"line", "branch", "user"})
    if unknown:
        fail("unexpected point types " + ", ".join(unknown))

    sources = {}
    for name in sorted({point.file for point in points}):
        if not pathlib.Path(name).is_file():
            fail(f"{name} is in the coverage data but not in the tree")
        sources[name] = pathlib.Path(name).read_text().splitlines()

    entries = read_exclusions(args.exclusions)
    for entry in entries:
        if not pathlib.Path(entry["file"]).is_file():
            fail(f"{entry['where']} names a missing file {entry['file']}")
        entry["ranges"] = find_ranges(entry, pathlib.Path(entry["file"]).read_text().splitlines())

    # A file that no run reached would otherwise drop out of the totals unseen. Only a file of
    # continuous assignments without ?: gives Verilator nothing to count, and it puts no point in
    # the functions of a package.
    whole_files = {entry["file"] for entry in entries if entry["text"] == "*"}
    for path in sorted(pathlib.Path(args.rtl).rglob("*.sv")):
        name = path.as_posix()
        code = COMMENT.sub("", path.read_text())
        if MODULE.search(code) and PROCEDURAL.search(code) and name not in sources and name not in whole_files:
            fail(f"{name} has no coverage point in any run")

    # per file: lines with the hit state of every point that spans them, and branches
    line_state = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    covers = []
    missed = []
    narrow = [0, 0]
    for point, count in sorted(points.items()):
        entry = excluded(point, entries)
        if entry:
            entry["points"] += 1
            entry["lines"].add(point.line)
            continue
        if point.kind == "user":
            covers.append((point, count))
            continue
        if is_arm(point):
            branches[point.file][0] += count > 0
            branches[point.file][1] += 1
            if point.kind == "branch":
                narrow[0] += count > 0
                narrow[1] += 1
            if count == 0:
                missed.append(f"{point.file}:{point.line} branch {point.comment}")
            if point.comment in TERNARY:
                continue
        spanned = point.lines
        if not spanned and point.kind == "line":
            spanned = {point.line}
        for line in spanned:
            state = line_state[point.file]
            state[line] = state.get(line, True) and count > 0

    stale = [entry for entry in entries if entry["points"] == 0]

    cover_hits = collections.OrderedDict()
    for point, count in covers:
        key = (point.comment, point.file, point.line)
        cover_hits[key] = cover_hits.get(key, 0) + count
    for key, count in sorted(bound_covers.items(), key=lambda item: (item[0][1], item[0][2])):
        cover_hits[key] = count
    found = {name for name, _, _ in cover_hits}
    absent = sorted(declared_covers(args.rtl, args.covers) - found)

    rows = []
    total = [0, 0, 0, 0]
    for name in sorted(set(line_state) | set(branches)):
        line_hit = sum(line_state[name].values())
        line_total = len(line_state[name])
        branch_hit, branch_total = branches[name]
        for line, hit in sorted(line_state[name].items()):
            if not hit:
                missed.append(f"{name}:{line} line: {sources[name][line - 1].strip()}")
        rows.append((name, line_hit, line_total, branch_hit, branch_total))
        total = [total[0] + line_hit, total[1] + line_total, total[2] + branch_hit, total[3] + branch_total]

    units = collections.OrderedDict()
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        unit = name[len(rtl):].split("/")[0]
        sums = units.setdefault(unit, [0, 0, 0, 0])
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            sums[index] += value

    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    width = max(len(row[0]) for row in rows)
    report = [f"{'file':<{width}}  {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}"]
    for name, line_hit, line_total, branch_hit, branch_total in rows + [("total", *total)]:
        report.append(f"{name:<{width}}  {f'{line_hit}/{line_total}':>11} {shown(line_hit, line_total):>6}"
                      f"  {f'{branch_hit}/{branch_total}':>11} {shown(branch_hit, branch_total):>6}")
    report.append(f"Verilator branch points alone (two-way if/else and ?: arms): {narrow[0]}/{narrow[1]}"
                  f" {percent(*narrow):.1f}%")
    report.append("")
    report.append(f"{'unit':<{width}}  {'lines':>11} {'%':>6}  {'branches':>11} {'%':>6}")
    for unit, (line_hit, line_total, branch_hit, branch_total) in units.items():
        report.append(f"{rtl + unit:<{width}}  {f'{line_hit}/{line_total}':>11} {shown(line_hit, line_total):>6}"
                      f"  {f'{branch_hit}/{branch_total}':>11} {shown(branch_hit, branch_total):>6}")
    report.append("")
    for (name, file, line), count in cover_hits.items():
        report.append(f"cover {name} ({file}:{line}): {count} hits")
    for name in absent:
        report.append(f"cover {name}: not in the coverage data")
    report.append(f"cover points hit: {sum(1 for count in cover_hits.values() if count)}"
                  f"/{len(cover_hits) + len(absent)}")
    for entry in entries:
        if entry["lines"]:
            where = f"lines {min(entry['lines'])}-{max(entry['lines'])}" if len(entry["ranges"]) == 1 and \
                entry["ranges"][0][0] != entry["ranges"][0][1] else "line " + ", ".join(map(str, sorted(entry["lines"])))
            where = where.replace("line ", "lines ", 1) if "," in where else where
        else:
            where = "nothing"
        report.append(f"excluded {entry['file']} {where}, {entry['points']} point{'s' if entry['points'] != 1 else ''}: {entry['reason']}")
    for run in left_out:
        report.append(f"left out: {run} (known issue, failed)")
    report.append(f"runs merged: {len(kept)}")

    verdicts = []
    if line_percent < args.min:
        verdicts.append(f"line coverage {line_percent:.1f}% is below {args.min:g}%")
    if branch_percent < args.min:
        verdicts.append(f"branch coverage {branch_percent:.1f}% is below {args.min:g}%")
    for unit, (line_hit, line_total, branch_hit, branch_total) in units.items():
        if percent(line_hit, line_total) < args.min:
            verdicts.append(f"{rtl + unit} lines {percent(line_hit, line_total):.1f}% is below {args.min:g}%")
        if percent(branch_hit, branch_total) < args.min:
            verdicts.append(f"{rtl + unit} branches {percent(branch_hit, branch_total):.1f}% is below {args.min:g}%")
    for (name, _, _), count in cover_hits.items():
        if count == 0:
            verdicts.append(f"cover point {name} was never hit")
    for name in absent:
        verdicts.append(f"cover point {name} is not in the coverage data")
    if not cover_hits:
        verdicts.append("no cover point found")
    for entry in stale:
        verdicts.append(f"{entry['where']} excludes nothing")

    report.append("coverage: " + ("FAIL " + "; ".join(verdicts) if verdicts else "PASS"))
    pathlib.Path(args.summary).write_text("\n".join(report) + "\n")
    missed.sort(key=lambda text: (text.split(":")[0], int(text.split(":")[1].split()[0])))
    pathlib.Path(args.missed).write_text("\n".join(missed) + "\n")
    print("\n".join(report))
    return 1 if verdicts else 0


if __name__ == "__main__":
    sys.exit(main())
