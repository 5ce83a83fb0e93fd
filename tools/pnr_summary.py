#!/usr/bin/env python3
"""Summary of a layout run from the reports of the flow, the PDK's DRC and LVS."""

import argparse
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?"
SECTIONS = ("timing", "crossings", "sram", "limits", "routing", "supply", "area", "power slow",
            "power fast")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def split_sections(path):
    sections = {}
    name = None
    ended = False
    for line in read(path).splitlines():
        if ended and line.strip():
            raise ReportError(f"{path.name}: line after the end marker '{line}'")
        if line.startswith("section "):
            name = line[len("section "):].strip()
            sections[name] = []
        elif line == "end":
            ended = True
        elif name is None:
            if line.strip():
                raise ReportError(f"{path.name}: line before the first section '{line}'")
        else:
            sections[name].append(line)
    if not ended:
        raise ReportError(f"{path.name}: no end marker, the hook stopped early")
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        raise ReportError(f"{path.name}: no section {', '.join(missing)}")
    return sections


def timing(lines, corners, clocks):
    found = {}
    for line in lines:
        match = re.fullmatch(rf"timing (\S+) (\S+) ({NUMBER}|none) (\S+) ({NUMBER}|none) (\S+)", line)
        if not match:
            raise ReportError(f"timing: unparsed line '{line}'")
        corner, clock, setup, setup_end, hold, hold_end = match.groups()
        if setup == "none" or hold == "none":
            raise ReportError(f"timing: no timed path to {clock} at the {corner} corner")
        found[(corner, clock)] = (float(setup), setup_end, float(hold), hold_end)
    for corner in corners:
        for clock in clocks:
            if (corner, clock) not in found:
                raise ReportError(f"timing: no line for {clock} at the {corner} corner")
    return found


# Each ordered pair of clocks gets a line, with none where no path joins them.
def crossings(lines, corners, clocks):
    found = {}
    for line in lines:
        match = re.fullmatch(rf"crossing (\S+) (\S+) (\S+) (?:({NUMBER}) (\S+) (bounded|edges)|none - -) "
                             rf"(?:({NUMBER}) (\S+)|none -)", line)
        if not match:
            raise ReportError(f"crossings: unparsed line '{line}'")
        corner, launch, capture, setup, setup_end, kind, hold, hold_end = match.groups()
        if setup is None and hold is None:
            found[(corner, launch, capture)] = None
        else:
            found[(corner, launch, capture)] = (None if setup is None else float(setup), setup_end,
                                                kind or "-", None if hold is None else float(hold),
                                                hold_end)
    for corner in corners:
        for launch in clocks:
            for capture in clocks:
                if launch != capture and (corner, launch, capture) not in found:
                    raise ReportError(f"crossings: no line for {launch} to {capture} at the "
                                      f"{corner} corner")
    return found


def figure(value):
    return "-" if value is None else f"{value:.3f}"


def sram(lines):
    macros = []
    for line in lines:
        head = re.fullmatch(r"sram (\S+) (\S+)", line)
        if head:
            macros.append({"name": head.group(1), "master": head.group(2)})
            continue
        if not macros:
            if line.strip():
                raise ReportError(f"sram: unparsed line '{line}'")
            continue
        macro = macros[-1]
        output = re.match(rf"\s*({NUMBER})\s+({NUMBER}) [\^v] \S+/A_DOUT\[[0-9]+\] ", line)
        if output:
            macro.setdefault("clock_to_data", float(output.group(1)))
        slack = re.fullmatch(rf"\s*({NUMBER})\s+slack \((MET|VIOLATED)\)", line)
        if slack:
            macro["slack"] = float(slack.group(1))
    if not macros:
        raise ReportError("sram: no macro")
    for macro in macros:
        for key in ("clock_to_data", "slack"):
            if key not in macro:
                raise ReportError(f"sram: no {key.replace('_', ' ')} for {macro['name']}")
    return macros


def supply(lines):
    shapes = 0
    bare = []
    for line in lines:
        match = re.fullmatch(r"supply (\S+) VDD! ([0-9]+) ([0-9]+) VDDARRAY! ([0-9]+) ([0-9]+) "
                             r"VSS! ([0-9]+) ([0-9]+)", line)
        if not match:
            raise ReportError(f"supply: unparsed line '{line}'")
        counts = list(map(int, match.groups()[1:]))
        for pin, (reached, total) in zip(("VDD!", "VDDARRAY!", "VSS!"), zip(counts[::2], counts[1::2])):
            if total == 0:
                raise ReportError(f"supply: no Metal4 shape of {pin} on {match.group(1)}")
            shapes += total
            if reached < total:
                bare.append(f"{match.group(1)} {pin} {total - reached} of {total}")
    if not lines:
        raise ReportError("supply: no macro")
    return len(lines), shapes, bare


def one_line(lines, name, pattern):
    values = [line for line in lines if line.strip()]
    if len(values) != 1:
        raise ReportError(f"{name}: {len(values)} lines, one expected")
    match = re.fullmatch(pattern, values[0])
    if not match:
        raise ReportError(f"{name}: unparsed line '{values[0]}'")
    return match.groups()


def area(lines):
    figures = {}
    for line in lines:
        match = re.fullmatch(rf"area (die|core) ({NUMBER}) ({NUMBER})", line)
        if match:
            figures[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            continue
        match = re.fullmatch(rf"area (cells|macros) ({NUMBER})", line)
        if not match:
            raise ReportError(f"area: unparsed line '{line}'")
        figures[match.group(1)] = float(match.group(2))
    for key in ("die", "core", "cells", "macros"):
        if key not in figures:
            raise ReportError(f"area: no {key} line")
    return figures


def power(lines, corner):
    for line in lines:
        match = re.fullmatch(rf"Total\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+100\.0%",
                             line.strip())
        if match:
            return float(match.group(4))
    raise ReportError(f"power {corner}: no Total line")


def route_violations(log_path, report_path):
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.", read(log_path))
    if not counts:
        raise ReportError(f"{log_path.name}: no violation count of the detailed router")
    read(report_path)
    return int(counts[-1])


def runtime(path):
    match = re.fullmatch(r"flow ([0-9]+) s, exit ([0-9]+)", read(path).strip())
    if not match:
        raise ReportError(f"{path.name}: unparsed run time")
    if match.group(2) != "0":
        raise ReportError(f"the flow exited with {match.group(2)}")
    return int(match.group(1))


# The whole-die checks run outside make pnr, so their results may be missing. A DRC folder
# without result.txt is a run that crashed or was stopped, and pnr-drc writes that file only
# when both runs gave a verdict.
def drc(folder):
    if not folder.is_dir():
        return None
    path = folder / "result.txt"
    if not path.is_file():
        return "no result"
    lines = read(path).splitlines()
    if not lines or lines[0] != "die" or lines[-1] != "end":
        raise ReportError(f"{path}: no die line or end marker")
    rules = {}
    waived = {}
    for line in lines[1:-1]:
        match = re.fullmatch(r"rule (\S+) ([0-9]+)", line)
        waiver = re.fullmatch(r"waived (\S+) (\S+) ([0-9]+)", line)
        if match:
            rules[match.group(1)] = int(match.group(2))
        elif waiver:
            waived[(waiver.group(1), waiver.group(2))] = int(waiver.group(3))
        else:
            raise ReportError(f"{path}: unparsed line '{line}'")
    return rules, waived


# An LVS log without the deck's verdict is a crash or a run stopped by the memory cap. A match
# counts only with the runner's exit 0 in the status file that pnr-lvs writes.
def lvs(log_path, status_path):
    if not log_path.is_file():
        return None
    text = log_path.read_text(errors="replace")
    if re.search(r"Netlists don't match", text):
        return "mismatch"
    if not re.search(r"Netlists match", text):
        return "no verdict"
    if not status_path.is_file():
        return "no exit status"
    match = re.fullmatch(r"lvs [0-9]+ s, exit ([0-9]+)", status_path.read_text().strip())
    if not match:
        raise ReportError(f"{status_path}: unparsed exit status")
    return "match" if match.group(1) == "0" else f"match line but runner exit {match.group(1)}"


def drc_window(path):
    if not path.is_file():
        return None
    lines = read(path).splitlines()
    if not lines or lines[-1] != "end":
        raise ReportError(f"{path.name}: no end marker")
    box = re.fullmatch(rf"window ({NUMBER}) ({NUMBER}) ({NUMBER}) ({NUMBER})", lines[0])
    band = re.fullmatch(rf"border ({NUMBER}) ([0-9]+)", lines[1]) if len(lines) > 1 else None
    if not box or not band:
        raise ReportError(f"{path.name}: unparsed window or border line")
    rules = {}
    waived = {}
    for line in lines[2:-1]:
        match = re.fullmatch(r"rule (\S+) ([0-9]+)", line)
        waiver = re.fullmatch(r"waived (\S+) (\S+) ([0-9]+)", line)
        if match:
            rules[match.group(1)] = int(match.group(2))
        elif waiver:
            waived[(waiver.group(1), waiver.group(2))] = int(waiver.group(3))
        else:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
    return box.groups(), band.group(1), int(band.group(2)), rules, waived


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--runtime", type=Path, required=True)
    parser.add_argument("--drc", type=Path, required=True)
    parser.add_argument("--lvs-log", type=Path, required=True)
    parser.add_argument("--lvs-status", type=Path, required=True)
    parser.add_argument("--drc-window", type=Path, required=True)
    parser.add_argument("--corner", action="append", required=True)
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--title", required=True)
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()

    try:
        sections = split_sections(args.reports / "6_signoff.rpt")
        slacks = timing(sections["timing"], args.corner, args.clock)
        crossing_slacks = crossings(sections["crossings"], args.corner, args.clock)
        macros = sram(sections["sram"])
        slews, caps, fanouts = map(int, one_line(sections["limits"], "limits",
                                                 r"limits ([0-9]+) ([0-9]+) ([0-9]+)"))
        nets, unrouted = map(int, one_line(sections["routing"], "routing",
                                           r"routing ([0-9]+) ([0-9]+)"))
        supplies = supply(sections["supply"])
        areas = area(sections["area"])
        powers = {corner: power(sections[f"power {corner}"], corner) for corner in args.corner}
        violations = route_violations(args.logs / "5_2_route.log", args.reports / "5_route_drc.rpt")
        seconds = runtime(args.runtime)
        drc_rules = drc(args.drc)
        lvs_result = lvs(args.lvs_log, args.lvs_status)
        window = drc_window(args.drc_window)
    except ReportError as error:
        print(f"pnr-report: {error}", file=sys.stderr)
        return 1

    die_w, die_h = areas["die"]
    core_w, core_h = areas["core"]
    core = core_w * core_h
    free = core - areas["macros"]
    lines = [args.title, ""]
    lines.append(f"die {die_w:.2f} x {die_h:.2f} um ({die_w * die_h / 1e6:.3f} mm2), "
                 f"core {core_w:.2f} x {core_h:.2f} um ({core / 1e6:.3f} mm2)")
    lines.append(f"standard cells {areas['cells'] / 1e6:.3f} mm2 without fill cells, "
                 f"macros {areas['macros'] / 1e6:.3f} mm2")
    lines.append(f"utilization {100 * (areas['cells'] + areas['macros']) / core:.1f} % of the core, "
                 f"{100 * areas['cells'] / free:.1f} % of the core outside the macros")
    lines.append("")
    lines.append("Worst slack on extracted wires (ns)")
    lines.append(f"{'corner':8} {'clock':10} {'setup':>8} {'hold':>8}")
    for corner in args.corner:
        for clock in args.clock:
            setup, _, hold, _ = slacks[(corner, clock)]
            lines.append(f"{corner:8} {clock:10} {setup:8.3f} {hold:8.3f}")
    lines.append("")
    lines.append("Clock crossings on extracted wires (ns), setup bounded by set_max_delay (bounded) or")
    lines.append("timed at the clock edges (edges), hold at the nearest edges")
    lines.append(f"{'corner':8} {'launch':10} {'capture':10} {'setup':>8} {'':8} {'hold':>8}")
    unjoined = 0
    for corner in args.corner:
        for launch in args.clock:
            for capture in args.clock:
                if launch == capture:
                    continue
                figures = crossing_slacks[(corner, launch, capture)]
                if figures is None:
                    unjoined += 1
                    continue
                setup, _, kind, hold, _ = figures
                lines.append(f"{corner:8} {launch:10} {capture:10} {figure(setup):>8} {kind:8} "
                             f"{figure(hold):>8}")
    for corner in args.corner:
        joined = [figures for (where, _, _), figures in crossing_slacks.items()
                  if where == corner and figures is not None]
        setups = [figures[0] for figures in joined if figures[0] is not None]
        holds = [figures[3] for figures in joined if figures[3] is not None]
        lines.append(f"worst crossing at the {corner} corner: setup "
                     f"{figure(min(setups) if setups else None)}, hold "
                     f"{figure(min(holds) if holds else None)}")
    lines.append(f"pairs of clocks without a path between them: {unjoined}")
    lines.append("")
    lines.append("SRAM read paths at the slow corner (ns)")
    lines.append(f"{'macro':34} {'clock to data':>13} {'slack':>8}  instance")
    for macro in sorted(macros, key=lambda macro: macro["slack"]):
        lines.append(f"{macro['master']:34} {macro['clock_to_data']:13.3f} {macro['slack']:8.3f}  "
                     f"{macro['name']}")
    lines.append("")
    lines.append(f"routed nets {nets - unrouted} of {nets}, router DRC violations {violations}")
    macro_count, shape_count, bare = supplies
    lines.append(f"macro supply pins: {shape_count} Metal4 shapes of VDD!, VDDARRAY! and VSS! "
                 f"on {macro_count} macros, {len(bare)} groups without a via to Metal5")
    lines.extend(f"  {item}" for item in bare)
    lines.append(f"limit violations: max slew {slews}, max capacitance {caps}, max fanout {fanouts}")
    lines.append("power " + ", ".join(f"{powers[corner] * 1e3:.1f} mW at the {corner} corner"
                                      for corner in args.corner))
    lines.append(f"flow run time {seconds // 60} min {seconds % 60} s")
    if window is None:
        lines.append(f"PDK DRC of the window: no result ({args.drc_window})")
    else:
        (x0, y0, x1, y1), border, outside, window_rules, window_waived = window
        lines.append(f"PDK DRC of the window {x0},{y0} to {x1},{y1} um, rule tables without "
                     f"density and extra rules: {sum(window_rules.values())} violations "
                     f"({outside} markers reaching into the {border} um border of the clip "
                     f"not counted)")
        lines.extend(f"  {rule} {count}" for rule, count in sorted(window_rules.items()))
        lines.extend(f"  waived: {rule} {count} inside PDK cell {cell} (syn/pnr/drc_waivers.tsv)"
                     for (rule, cell), count in sorted(window_waived.items()))
    if drc_rules is None:
        lines.append(f"PDK DRC of the whole die: not run, no folder {args.drc} (make pnr-drc)")
    elif drc_rules == "no result":
        lines.append(f"PDK DRC of the whole die: NO RESULT, {args.drc} holds no result.txt "
                     f"(a run crashed or was stopped, see its drc.log)")
    else:
        die_rules, die_waived = drc_rules
        lines.append(f"PDK DRC of the whole die, rule tables and density: "
                     f"{sum(die_rules.values())} violations")
        lines.extend(f"  {rule} {count}" for rule, count in sorted(die_rules.items()))
        lines.extend(f"  waived: {rule} {count} inside PDK cell {cell} (syn/pnr/drc_waivers.tsv)"
                     for (rule, cell), count in sorted(die_waived.items()))
    if lvs_result is None:
        lines.append(f"PDK LVS: not run, no log {args.lvs_log} (make pnr-lvs)")
    elif lvs_result == "match":
        lines.append("PDK LVS: netlists match")
    elif lvs_result == "mismatch":
        lines.append("PDK LVS: netlists DO NOT MATCH")
    else:
        lines.append(f"PDK LVS: NO RESULT ({lvs_result}, see {args.lvs_log})")

    unmet = []
    for (corner, clock), (setup, setup_end, hold, hold_end) in sorted(slacks.items()):
        if setup < 0:
            unmet.append(f"setup {clock} {corner} {setup:.3f} ns at {setup_end}")
        if hold < 0:
            unmet.append(f"hold {clock} {corner} {hold:.3f} ns at {hold_end}")
    for (corner, launch, capture), figures in sorted(crossing_slacks.items()):
        if figures is None:
            continue
        setup, setup_end, _, hold, hold_end = figures
        if setup is not None and setup < 0:
            unmet.append(f"setup {launch} to {capture} {corner} {setup:.3f} ns at {setup_end}")
        if hold is not None and hold < 0:
            unmet.append(f"hold {launch} to {capture} {corner} {hold:.3f} ns at {hold_end}")
    if unrouted:
        unmet.append(f"{unrouted} unrouted nets")
    if violations:
        unmet.append(f"{violations} router DRC violations")
    if window is None:
        unmet.append("no PDK DRC result for the window")
    elif window[3]:
        unmet.append(f"{sum(window[3].values())} PDK DRC violations in the window")
    if drc_rules == "no result":
        unmet.append("no PDK DRC result for the whole die")
    elif drc_rules and drc_rules[0]:
        unmet.append(f"{sum(drc_rules[0].values())} PDK DRC violations on the whole die")
    if bare:
        unmet.append("macro supply shapes without a via to Metal5")
    if lvs_result == "mismatch":
        unmet.append("LVS mismatch")
    elif lvs_result not in (None, "match"):
        unmet.append(f"no LVS result ({lvs_result})")
    lines.append("")
    lines.extend(["NOT MET"] + [f"  {item}" for item in unmet] if unmet else ["sign-off criteria met"])
    unchecked = [name for name, result in (("PDK DRC of the whole die", drc_rules),
                                           ("PDK LVS", lvs_result)) if result is None]
    if unchecked:
        lines.append(f"not checked in this run: {', '.join(unchecked)}")

    text = "\n".join(lines) + "\n"
    args.output.write_text(text)
    print(text, end="")
    return 1 if unmet else 0


if __name__ == "__main__":
    sys.exit(main())
