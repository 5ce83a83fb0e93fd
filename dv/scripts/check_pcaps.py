#!/usr/bin/env python3
"""Check the PHY captures of a testbench run with tshark.

Every capture holds the frames one PHY saw from the switch, FCS included.
Its side file NAME.pcap.expect, written by the testbench, gives the frame
count and how many frames may carry a bad FCS. A capture fails when tshark
cannot read it, when the count differs, or when more frames than allowed have
a bad or undecidable FCS.
"""

import argparse
import pathlib
import shutil
import subprocess
import sys

# The captures are plain LINKTYPE_ETHERNET, which does not say whether the FCS
# is present, so the dissector is told to take the last four bytes as FCS.
TSHARK_OPTIONS = [
    "-n",
    "-o", "eth.fcs:Always",
    "-o", "eth.check_fcs:TRUE",
    "-T", "fields",
    "-E", "separator=\t",
    "-e", "frame.number",
    "-e", "frame.len",
    "-e", "eth.src",
    "-e", "eth.dst",
    "-e", "eth.fcs.status",
]

FCS_GOOD = "1"
FCS_BAD = "0"
HARMLESS_STDERR = ("Running as user",)


def read_expect(path):
    side = pathlib.Path(str(path) + ".expect")
    if not side.is_file():
        raise ValueError(f"missing {side.name}")
    values = {}
    for line in side.read_text().splitlines():
        if not line.strip():
            continue
        key, value = line.split()
        values[key] = int(value)
    for key in ("frames", "bad_fcs_allowed"):
        if key not in values:
            raise ValueError(f"{side.name} has no {key}")
    return values


def check(path, tshark, verbose):
    expect = read_expect(path)
    result = subprocess.run([tshark, "-r", str(path)] + TSHARK_OPTIONS,
                            capture_output=True, text=True, check=False)
    complaints = [line for line in result.stderr.splitlines()
                  if line.strip() and not line.startswith(HARMLESS_STDERR)]
    if result.returncode != 0 or complaints:
        raise ValueError(f"tshark exit {result.returncode}: {' '.join(complaints)}")

    rows = [line.split("\t") for line in result.stdout.splitlines() if line.strip()]
    bad = []
    for row in rows:
        if len(row) != 5:
            raise ValueError(f"unparsed tshark line {row}")
        number, length, source, dest, status = row
        if verbose:
            print(f"  {number:>5} {length:>5} {source} -> {dest} fcs {status or '?'}")
        if status != FCS_GOOD:
            kind = "bad" if status == FCS_BAD else "undecided"
            bad.append(f"frame {number} ({length} bytes, {source} -> {dest}) {kind} FCS")

    if len(rows) != expect["frames"]:
        raise ValueError(f"{len(rows)} frames decoded, testbench wrote {expect['frames']}")
    if len(bad) > expect["bad_fcs_allowed"]:
        raise ValueError(f"{len(bad)} frames with bad FCS, {expect['bad_fcs_allowed']} allowed: "
                         + "; ".join(bad[:5]))
    return len(rows), len(bad)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("paths", nargs="+", help="capture files or run folders")
    parser.add_argument("-v", "--verbose", action="store_true", help="list every frame")
    args = parser.parse_args()

    tshark = shutil.which("tshark")
    if tshark is None:
        print("FAIL: tshark not found")
        return 1

    captures = []
    for name in args.paths:
        path = pathlib.Path(name)
        captures += sorted(path.glob("*.pcap")) if path.is_dir() else [path]
    if not captures:
        print("FAIL: no capture found")
        return 1

    passed = failed = 0
    for path in captures:
        try:
            frames, bad = check(path, tshark, args.verbose)
            print(f"ok   {path}: {frames} frames, {bad} with bad FCS")
            passed += 1
        except (ValueError, OSError) as error:
            print(f"FAIL {path}: {error}")
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
