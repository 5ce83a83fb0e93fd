#!/usr/bin/env python3
"""Summary of a synthesis run from the reports of tools/synth.tcl."""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def results(folder):
    text = read(folder / "results.rpt")
    figures = {}
    for key in ("cells", "registers", "area", "worst slack", "total negative slack"):
        match = re.search(rf"^{key} ({NUMBER})$", text, re.M)
        if not match:
            raise ReportError(f"results.rpt: no '{key}' line")
        figures[key] = float(match.group(1))
    return figures


def cell_usage(folder):
    text = read(folder / "cells.rpt")
    total = re.search(rf"^\s*([0-9]+)\s+({NUMBER}) cells$", text, re.M)
    if not total:
        raise ReportError("cells.rpt: no total line")
    usage = {"macro": [0, 0.0], "standard": [0, 0.0]}
    for count, area, name in re.findall(rf"^\s*([0-9]+)\s+({NUMBER})\s+(\S+)$", text, re.M):
        if name == "cells":
            continue
        kind = "macro" if name.startswith("RM_IHPSG13_") else "standard"
        usage[kind][0] += int(count)
        usage[kind][1] += float(area)
    counted = usage["macro"][0] + usage["standard"][0]
    if counted != int(total.group(1)):
        raise ReportError(f"cells.rpt: cell lines add up to {counted}, not {total.group(1)}")
    return usage


def clocks(folder, expected):
    text = read(folder / "clocks.txt")
    found = {}
    for line in text.splitlines():
        match = re.fullmatch(rf"(\S+) ({NUMBER})", line.strip())
        if not match:
            raise ReportError(f"clocks.txt: unparsed line '{line}'")
        found[match.group(1)] = float(match.group(2))
    missing = [name for name in expected if name not in found]
    if missing:
        raise ReportError(f"clocks.txt: no clock {' '.join(missing)}")
    return found


def paths(folder, clock, crossing=False):
    report = f"{'crossings' if crossing else 'paths'}_{clock}.rpt"
    text = read(folder / report)
    if crossing and text.strip() == "no path is found":
        return []
    blocks = re.split(r"^(?=Endpoint )", text, flags=re.M)
    parsed = []
    for block in blocks:
        if not block.startswith("Endpoint "):
            continue
        head = re.match(rf"Endpoint (\S+), slack ({NUMBER})\n"
                        rf"Startpoint (\S+), (?:rising|falling) edge of (\S+)\n", block)
        slack = re.search(rf"^\s+({NUMBER})\s+slack \((?:MET|met|violated)\)", block, re.M)
        if not head or not slack:
            raise ReportError(f"{report}: unparsed path\n{block[:400]}")
        if (head.group(4) != clock) != crossing:
            raise ReportError(f"{report}: path launched by {head.group(4)}")
        cells = [cell for pin, cell in re.findall(r"\S+/(\S+) -> \S+ \((\S+)\)", block)
                 if pin not in ("CLK", "A_CLK")]
        parsed.append({
            "end": head.group(1),
            "slack": float(head.group(2)),
            "start": head.group(3),
            "launch": head.group(4),
            "cells": cells,
        })
    if not parsed:
        raise ReportError(f"{report}: no timed path")
    return parsed


def failing(folder, clock):
    text = read(folder / f"failing_{clock}.rpt")
    ends = []
    if text.strip() == "no path is found":
        return ends
    for line in text.splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(rf"Endpoint (\S+), slack ({NUMBER})(?:, from (\S+))?", line.strip())
        if not match:
            raise ReportError(f"failing_{clock}.rpt: unparsed line '{line}'")
        ends.append((match.group(1), float(match.group(2)), match.group(3) or "?"))
    return ends


def register_group(name):
    # Bits of one register, and of one register in every generate copy, share a group.
    name = re.sub(r"\$.*$", "", name)
    name = re.sub(r"/[A-Z_]+(\[[0-9]+\])?$", "", name)
    return re.sub(r"\[[0-9]+\]", "[*]", name)


def failing_groups(ends):
    groups = {}
    for end, slack, start in ends:
        key = (register_group(start), register_group(end))
        worst, count = groups.get(key, (slack, 0))
        groups[key] = (min(worst, slack), count + 1)
    return sorted(groups.items(), key=lambda item: item[1][0])


def log_checks(log):
    text = read(log)
    refused = re.findall(r"^(?:ERROR|Warning: \[SDC-\d+\]).*$", text, re.M)
    if refused:
        raise ReportError("synthesis log: " + "; ".join(refused[:5]))
    estimate = re.search(r"^Note: \[FLOW-040\] (.*)$", text, re.M)
    if not estimate:
        raise ReportError("synthesis log: no FLOW-040 result line")
    return estimate.group(1)


def logic_mix(cells):
    counts = {}
    for cell in cells:
        kind = re.sub(r"^sg13g2_", "", cell)
        counts[kind] = counts.get(kind, 0) + 1
    common = sorted(counts.items(), key=lambda item: (-item[1], item[0]))[:3]
    return " ".join(f"{kind}x{count}" for kind, count in common)


def summary(args):
    folder = Path(args.folder)
    figures = results(folder)
    usage = cell_usage(folder)
    periods = clocks(folder, args.clock)
    estimate = log_checks(Path(args.log))

    lines = [
        f"synthesis of {args.top}, corner {args.corner}, {args.date}",
        f"RTL: {args.rtl}",
        "",
        "Setup timing of the netlist with ideal clocks, wires by fan-out and no layout repair.",
        "Hold is not timed at this step. The crossings are the paths that the clock captures from",
        "another clock, each bounded by its set_max_delay.",
        f"{'clock':<12} {'period':>8} {'WNS':>9} {'crossing':>9} {'TNS':>11} {'failing':>8}",
    ]
    worst = {}
    crossings = {}
    groups = {}
    for clock in args.clock:
        clock_paths = paths(folder, clock)
        crossing_paths = paths(folder, clock, crossing=True)
        ends = failing(folder, clock)
        slacks = [slack for _, slack, _ in ends]
        wns = clock_paths[0]["slack"]
        crossing_wns = crossing_paths[0]["slack"] if crossing_paths else None
        tns = sum(slacks)
        if (min(wns, crossing_wns if crossing_paths else wns) < 0) != bool(slacks):
            raise ReportError(f"{clock}: worst slack {wns} disagrees with {len(slacks)} failing ends")
        worst[clock] = clock_paths
        crossings[clock] = crossing_paths
        groups[clock] = failing_groups(ends)
        crossing_text = "-" if crossing_wns is None else f"{crossing_wns:.3f}"
        lines.append(f"{clock:<12} {periods[clock]:8.3f} {wns:9.3f} {crossing_text:>9} {tns:11.3f} "
                     f"{len(slacks):8d}")
    # Every endpoint is captured by one clock, so the failing ends of the clocks add up to the whole.
    clock_tns = sum(sum(slack for _, slack, _ in failing(folder, clock)) for clock in args.clock)
    if abs(clock_tns - figures["total negative slack"]) > 0.01 + 1e-4 * abs(clock_tns):
        raise ReportError(f"clock TNS {clock_tns:.3f} differs from the total "
                          f"{figures['total negative slack']:.3f}")
    lines += [
        "",
        f"worst slack {figures['worst slack']:.3f} ns, total negative slack "
        f"{figures['total negative slack']:.3f} ns",
        f"layout estimate: {estimate}",
        "",
        f"cells {int(figures['cells'])} (registers {int(figures['registers'])}), "
        f"area {figures['area']:.1f} um2",
        f"standard cells {usage['standard'][0]}, area {usage['standard'][1]:.1f} um2",
        f"SRAM macros {usage['macro'][0]}, area {usage['macro'][1]:.1f} um2",
    ]

    for clock in args.clock:
        lines += ["", f"Worst paths of {clock} (levels of logic, commonest cells)"]
        for path in worst[clock]:
            lines.append(f"{path['slack']:8.3f} {len(path['cells']):3d}  {path['start']} -> {path['end']}")
            lines.append(f"{'':13}{logic_mix(path['cells'])}")

    lines += ["", "Worst crossing paths (launch clock, levels of logic)"]
    for clock in args.clock:
        for path in crossings[clock][:3]:
            lines.append(f"{path['slack']:8.3f} {len(path['cells']):3d}  {path['launch']} -> {clock}  "
                         f"{path['start']} -> {path['end']}")

    lines += ["", "Failing endpoints by register, with the startpoint of each worst path",
              f"{'clock':<12} {'worst':>8} {'ends':>6}  start -> end"]
    for clock in args.clock:
        for (start, end), (slack, count) in groups[clock]:
            lines.append(f"{clock:<12} {slack:8.3f} {count:6d}  {start} -> {end}")

    misses = [clock for clock in args.clock if worst[clock][0]["slack"] < 0]
    lines.append("")
    if misses:
        lines.append("TIMING MISSED: " + " ".join(misses))
    else:
        lines.append("timing met on every clock")

    # A crossing over its bound is a fault of the crossing logic, which the layout cannot mend.
    late = [f"{path['launch']} -> {clock} {path['slack']:.3f} ns at {path['end']}"
            for clock in args.clock for path in crossings[clock][:1] if path["slack"] < 0]
    if late:
        lines.append("CROSSING OVER ITS BOUND: " + "; ".join(late))
    return "\n".join(lines) + "\n", late


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--folder", required=True)
    parser.add_argument("--log", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--date", required=True)
    parser.add_argument("--corner", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()
    try:
        text, late = summary(args)
    except (ReportError, ValueError) as error:
        print(f"synth: FAIL: {error}", file=sys.stderr)
        return 1
    Path(args.output).write_text(text)
    print(text, end="")
    if late:
        print("synth: FAIL: crossing over its bound", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
