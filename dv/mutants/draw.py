#!/usr/bin/env python3
"""Draw the mutant lines once and write the mutant table.

Candidate lines are RTL statements that hold at least one operator of the fixed list. They are
split into control and data lines, and shuf draws half of the rows from each. The table is
written once, before any mutant runs; a later draw only appends rows.
"""
import argparse
import pathlib
import re
import subprocess

OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"), (" + ", " - "), (" - ", " + "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (">=", ">"), (" > ", " >= "), (" < ", " <= "),
    (" & ", " | "), (" | ", " & "), ("'0", "'1"), ("!", ""), ("~", ""),
]
CONTROL = re.compile(r"\bif \(|\bcase \(|\?|valid|ready|req|gnt|grant|state|busy|full|empty|"
                     r"stall|done|fire|last|skip|drop|accept")
SKIP = re.compile(r"^\s*(//|`|input|output|logic|localparam|parameter|typedef|module|endmodule|"
                  r"import|function|endfunction|end\b|begin\b|else\s*$|\.|\)|assert|cover)")
# Test that runs each unit's rows: make target in a copy of the tree.
TESTS = [
    ("rtl/mac/", "test-unit-mac-1"),
    ("rtl/fdb/", "test-unit-fdb-1"),
    ("rtl/buf/", "test-unit-qm-1"),
    ("rtl/egress/", "test-unit-egress-1"),
    ("rtl/cls/lrs_cpu_tx.sv", "run-top-tb_single_cpu_tx_errors_s1"),
    ("rtl/cls/", "test-unit-cls-1"),
    ("rtl/regs/", "run-top-tb_single_regs_s1"),
    ("rtl/ring/lrs_ring_tx.sv", "run-top-tb_ring_smoke_s1"),
    ("rtl/ring/lrs_ring_window.sv", "run-top-tb_ring_smoke_s1"),
    ("rtl/ring/", "test-unit-ring-1"),
    ("rtl/common/lrs_afifo.sv", "test-unit-afifo-1"),
    ("rtl/", "run-top-tb_single_random_single_s1"),
]
EXCLUDE = ("rtl/pkg/", "lrs_qm_owner.sv", "lrs_assert.svh")


def operator_for(text, start):
    for k in range(len(OPERATORS)):
        old, new = OPERATORS[(start + k) % len(OPERATORS)]
        if old == "!" and not re.search(r"!(?!=)", text):
            continue
        if old in text:
            return old, new
    return None


def mutate(text, old, new):
    if old == "!":
        return re.sub(r"!(?!=)", "", text, count=1)
    return text.replace(old, new, 1)


def candidates(root):
    control, data = [], []
    for path in sorted(root.glob("rtl/**/*.sv")):
        rel = path.relative_to(root).as_posix()
        if any(part in rel for part in EXCLUDE):
            continue
        in_check = False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            code = line.split("//")[0].rstrip()
            if "LRS_ASSERT" in code or "LRS_COVER" in code:
                in_check = not code.endswith(")")
                continue
            if in_check:
                in_check = not code.endswith(")")
                continue
            if not code.strip() or SKIP.match(code) or operator_for(code, 0) is None:
                continue
            (control if CONTROL.search(code) else data).append(f"{rel}:{number}")
    return control, data


def shuf(items, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    pathlib.Path("/tmp/lrs_mutant_seed").write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/lrs_mutant_seed"],
                         input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return out.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="lepel-rsw")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()
    root = pathlib.Path(".")
    table = pathlib.Path(args.table)
    rows = table.read_text().splitlines() if table.exists() else []
    if not rows:
        rows = ["# id\tfile\tline\tkind\told\tnew\ttarget"]
    taken = {tuple(r.split("\t")[1:3]) for r in rows[1:]}
    control, data = candidates(root)
    drawn = [("control", c) for c in shuf(control, args.count // 2, args.seed)]
    drawn += [("data", d) for d in shuf(data, args.count - args.count // 2, args.seed)]
    next_id = max([int(r.split("\t")[0][1:]) for r in rows[1:]] + [0]) + 1
    for kind, place in drawn:
        rel, number = place.split(":")
        if (rel, number) in taken:
            continue
        text = (root / rel).read_text().splitlines()[int(number) - 1]
        old, new = operator_for(text.split("//")[0], next_id)
        target = next(t for prefix, t in TESTS if rel.startswith(prefix))
        rows.append("\t".join([f"M{next_id:02d}", rel, number, kind, text.strip(),
                               mutate(text, old, new).strip(), target]))
        next_id += 1
    table.write_text("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
