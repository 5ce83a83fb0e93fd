#!/usr/bin/env bash
# Equivalence proofs of the surviving mutants. Fails unless every proof passes.
set -uo pipefail
cd "$(dirname "$0")/../../.."

here=dv/mutants/equiv
build=build/equiv
# seconds per proof; the slowest proof takes about 15 s on an idle machine
limit=600
failed=0

for tool in python3 yosys sby yosys-smtbmc yices-smt2 bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "equiv: $tool not found"
    exit 1
  fi
done

qm=(--top lrs_qm --sources pkg/lrs_pkg.sv common/lrs_fifo.sv buf/lrs_buf_arb.sv buf/lrs_qm.sv)
regs=(--top lrs_regs --sources pkg/lrs_pkg.sv pkg/lrs_ring_pkg.sv pkg/lrs_regs_pkg.sv regs/lrs_regs_ring.sv
  regs/lrs_regs_cnt.sv regs/lrs_regs_fdb.sv regs/lrs_regs.sv)
fdb=(--top lrs_fdb --sources pkg/lrs_pkg.sv fdb/lrs_fdb_epochs.sv fdb/lrs_fdb_walker.sv fdb/lrs_fdb.sv)
queues=(--top lrs_egress_queues --sources pkg/lrs_pkg.sv pkg/lrs_ring_pkg.sv egress/lrs_egress_queues.sv)
client=(--top lrs_ring_client --sources pkg/lrs_pkg.sv pkg/lrs_ring_pkg.sv ring/lrs_ring_timer.sv
  ring/lrs_ring_client.sv)

# status of one sby work directory
verdict() {
  local name=$1 workdir=$2 status=""
  [[ -f "$workdir/status" ]] && status=$(cut -d' ' -f1 "$workdir/status")
  if [[ "$status" == PASS ]]; then
    echo "$name PASS"
  else
    echo "$name FAIL (${status:-no status, killed after ${limit} s or crashed}), see $workdir/logfile.txt"
    tail -n 5 "$workdir/logfile.txt" 2> /dev/null
    failed=1
  fi
}

# mutant, sby file, miter options
prove() {
  local id=$1 config=$2
  shift 2
  if ! python3 "$here/miter.py" "$id" "$@" --out "$build/$id"; then
    echo "$id FAIL, miter not built"
    failed=1
    return
  fi
  timeout "$limit" sby -f -d "$build/$id/sby" "$here/$config" > "$build/$id/sby.log" 2>&1
  verdict "${config%.sby}" "$build/$id/sby"
}

mkdir -p "$build"

prove M09 M09.sby "${qm[@]}" --free wb_prev_valid_q
prove M16 M16.sby "${regs[@]}"
prove M24 M24.sby "${fdb[@]}"
prove M33 M33.sby "${client[@]}"

# M30 for a port with the ring queue and one without
rm -rf "$build/M30"
built=1
for port in 0 4; do
  python3 "$here/miter.py" M30 "${queues[@]}" --param "Port=$port" --out "$build/M30/port$port" \
    || built=0
done
if [[ $built -eq 1 ]]; then
  timeout "$limit" sby -f --prefix "$build/M30/sby" "$here/M30.sby" > "$build/M30/sby.log" 2>&1
  verdict "M30 Port=0" "$build/M30/sby_port0"
  verdict "M30 Port=4" "$build/M30/sby_port4"
else
  echo "M30 FAIL, miter not built"
  failed=1
fi

# Not an equivalence: M20 matches the original only while the response outputs are valid.
prove M20 M20_valid.sby "${fdb[@]}" --free s1_op_q s2_op_q s3_wdata_q s3_set_q s3_rsp_q \
  s3_cpu_rsp_q --qualify rsp_o=rsp_valid_o cpu_rsp_o=cpu_done_o

[[ $failed -eq 0 ]]
