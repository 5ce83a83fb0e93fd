#!/usr/bin/env python3
"""Run the formal jobs in parallel and print one verdict line per property."""
import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent

# job name, sby file, task, form, properties
JOBS = [
    ("fdb_epochs", "fdb_epochs.sby", None, "proof",
     ["flush_stale_dead", "dead_ends_after_pass", "dead_wants_scrub"]),
    ("egress_ring", "egress_ring.sby", None, "proof",
     ["ring_one_test", "ring_two_frames", "ring_urgent_first", "ring_accept_rules",
      "ring_leave_once", "ring_not_lost", "ring_not_copied", "ring_cut_sent_test",
      "ring_test_taken", "ring_other_taken", "ring_held_for_engine", "ring_held_not_started",
      "ring_victim_offered", "ring_victims_in_order"]),
    ("qm_cells", "qm_cells.sby", "proof", "proof",
     ["cell_granted_free", "cell_count_kept"]),
    ("qm_cells_reuse", "qm_cells.sby", "reuse", "cover", ["cell_reused"]),
    ("ring_mgr", "ring_mgr.sby", None, "proof",
     ["ring_one_blocks", "mgr_windows_together", "mgr_return_waits", "mgr_change_opens",
      "mgr_flush_cause",
      "mgr_change_holds_windows"]),
    ("ring_mgr_ind", "ring_mgr_ind.sby", None, "bounded",
     ["mgr_open_indicated", "mgr_secondary_indicated", "mgr_release_indicated",
      "mgr_mark_indicated"]),
    ("ring_client", "ring_client.sby", None, "proof",
     ["client_held_blocks", "client_held_on_return", "client_release_rules", "client_seq_seen",
      "client_state_seen", "client_flush_rules", "client_window_on_change", "client_down_not_early",
      "client_down_on_time", "client_down_fields", "client_unknown_gate", "client_up_not_early",
      "client_up_on_time", "client_up_fields", "client_wait_on_window",
      "client_release_closing", "client_restart_holds", "client_restart_note"]),
    ("ring_roles", "ring_roles.sby", None, "proof",
     ["ring_roles_apart", "ring_idle_role_quiet", "ring_held_blocks", "ring_hold_start",
      "ring_hold_quiet", "ring_echo_after_flush", "ring_seq_shown", "ring_wait_while_up"]),
    ("ring_neighbour", "ring_neighbour.sby", None, "proof",
     ["nbr_shown_last", "nbr_wait_kept", "nbr_wait_ended"]),
    ("ring_window", "ring_window.sby", None, "proof",
     ["window_kept_open", "window_closed_on_time", "window_times", "window_retired"]),
]

# The reduced package of the queue manager proof: name, full value, reduced value
SMALL_PACKAGE = [("NumCells", "512", "4"), ("CellW", "9", "2"), ("ReserveCells", "8", "2")]


def small_package(out):
    text = (ROOT / "rtl/pkg/lrs_pkg.sv").read_text()
    for name, full, small in SMALL_PACKAGE:
        line = f"localparam int unsigned {name} = {full};"
        if text.count(line) != 1:
            sys.exit(f"formal: rtl/pkg/lrs_pkg.sv no longer has '{line}'")
        text = text.replace(line, f"localparam int unsigned {name} = {small};")
    (out / "small").mkdir(parents=True, exist_ok=True)
    (out / "small/lrs_pkg.sv").write_text(text)


def engine_and_depth(config):
    engine = re.search(r"^\[engines\]\n(?:\w+: )?(.+)$", config, re.M)
    depth = re.search(r"^(?:\w+: )?depth (\d+)$", config, re.M)
    return engine.group(1) if engine else "?", depth.group(1) if depth else None


def task_config(config, task):
    """Keep the lines of one task, drop those of the others."""
    if task is None:
        return config
    lines = []
    for line in config.splitlines():
        match = re.match(r"^(\w+): (.*)$", line)
        if match and not line.startswith("["):
            if match.group(1) != task:
                continue
            line = match.group(2)
        lines.append(line)
    return "\n".join(lines) + "\n"


def run_job(job, out, limit):
    name, sby, task, form, props = job
    # The build folder may lie outside the tree, so the path is written relative to the tree.
    config = (HERE / sby).read_text().replace("@FV@", os.path.relpath(out, ROOT))
    config = re.sub(r"^\[tasks\]\n(\w+\n)+\n", "", config, flags=re.M)
    config = task_config(config, task)
    engine, depth = engine_and_depth(config)
    sby_file = out / f"{name}.sby"
    sby_file.write_text(config)
    workdir = out / name
    start = time.monotonic()
    with open(out / f"{name}.log", "w") as log:
        try:
            subprocess.run(["sby", "-f", "-d", str(workdir), str(sby_file)], cwd=ROOT, stdout=log,
                           stderr=subprocess.STDOUT, timeout=limit)
            timed_out = False
        except subprocess.TimeoutExpired:
            timed_out = True
    seconds = time.monotonic() - start
    status = ""
    status_file = workdir / "status"
    if status_file.is_file() and status_file.read_text().split():
        status = status_file.read_text().split()[0]
    logtext = (workdir / "logfile.txt").read_text() if (workdir / "logfile.txt").is_file() else ""
    design = workdir / "model/design.il"
    present = design.read_text() if design.is_file() else ""
    failed = set(re.findall(r"failed assertion \S*?(\w+) at ", logtext))
    lines = []
    for prop in props:
        how = f"{form}, {engine}"
        if depth:
            how += f", induction depth {depth}" if form == "proof" else f", depth {depth}"
        if present and not re.search(rf"\b{prop}\b", present):
            verdict = "MISSING"
        elif timed_out:
            verdict = f"UNDECIDED (time limit {limit} s)"
        elif status == "PASS":
            verdict = "PASS"
        elif status == "FAIL":
            verdict = "FAIL" if prop in failed else "UNDECIDED (run stopped at a failure)"
        else:
            verdict = f"UNDECIDED ({status or 'no status'})"
        lines.append((verdict == "PASS", f"formal {name} {prop}: {verdict} ({how}, {seconds:.0f} s)"))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--limit", type=int, default=600, help="seconds per job")
    parser.add_argument("--jobs", nargs="*", help="job names, all by default")
    parser.add_argument("--parallel", type=int, default=4, help="jobs run at once")
    args = parser.parse_args()

    out = (ROOT / args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    small_package(out)
    jobs = [j for j in JOBS if not args.jobs or j[0] in args.jobs]
    with ThreadPoolExecutor(max_workers=max(1, min(args.parallel, len(jobs)))) as pool:
        results = list(pool.map(lambda j: run_job(j, out, args.limit), jobs))
    passed = True
    for lines in results:
        for ok, line in lines:
            print(line)
            passed &= ok
    print(f"formal: {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
