#!/bin/bash
set -euo pipefail

usage() {
  echo "usage: $0 --kept WORK TOP NETLIST FILELIST PARAMS KEPT UNITS [--only PATH|MODULE]" >&2
  echo "       $0 --module WORK TOP NETLIST_TOP NETLIST FILELIST [-G NAME=VALUE ..] [--blackbox MODULE ..]" >&2
  echo "       $0 --netlist WORK TOP NETLIST GOLDEN_NETLIST" >&2
  exit 2
}

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeram7_64x256.lib"
)
macro_lib=${libs[-1]}
macro=fakeram7_64x256
lib_list=$(printf "'%s', " "${libs[@]}")
wall_s=${EQUIV_WALL_S:-3600}
script=$(realpath "$0")

mode=${1:-}
shift || usage

# KEPT BORDERS
# Every kept module of the netlist is proved against its RTL with the kept
# modules below it as black boxes, one proof after another. The chain passes
# only if the plan covers every module of the netlist, every module of UNITS
# has a proof of its own and each proof passes.
if [ "$mode" = "--kept" ]; then
  [ $# -ge 7 ] || usage
  work=$1
  top=$2
  netlist=$3
  filelist=$4
  read -r -a params <<< "$5"
  read -r -a kept <<< "$6"
  read -r -a units <<< "$7"
  shift 7
  only=""
  if [ $# -gt 0 ]; then
    [ $# -eq 2 ] && [ "$1" = "--only" ] || usage
    only=$2
  fi

  rm -rf "$work"
  mkdir -p "$work"
  work=$(realpath "$work")
  python3 "$(dirname "$script")/equiv_plan.py" --netlist "$netlist" --top "$top" \
    --params "${params[@]}" --keep "${kept[@]}" --units "${units[@]}" --lib "$macro_lib" \
    --blackbox "$macro" --filelist "$filelist" --work "$work/plan"

  boxes=()
  for module in "${kept[@]}" "$macro"; do
    boxes+=(--blackbox "$module")
  done
  status=0
  count=0
  : > "$work/results.txt"
  while IFS=$'\t' read -r name source net_top params_text file; do
    if [ -n "$only" ] && [ "$only" != "$name" ] && [ "$only" != "$source" ]; then
      continue
    fi
    count=$((count + 1))
    folder=$work/$(printf '%s' "$name" | tr '/' '.' | tr -c 'A-Za-z0-9_.-' '_')
    proof_args=()
    if [ "$params_text" != "-" ]; then
      for param in $params_text; do
        proof_args+=(-G "$param")
      done
    fi
    echo "== $name: $source against $net_top"
    result=0
    "$script" --module "$folder" "$source" "$net_top" "$work/plan/$file" "$filelist" \
      "${proof_args[@]}" "${boxes[@]}" < /dev/null || result=$?
    [ $result -eq 0 ] || status=1
    printf "%-26s %-12s exit %s, %s\n" "$name" "$source" "$result" \
      "$(sed -n 's/^eqcheck exit [0-9]*, //p' "$folder/usage.txt" 2>/dev/null || true)" \
      >> "$work/results.txt"
  done < "$work/plan/plan.tsv"

  if [ $count -eq 0 ]; then
    echo "no proof is named ${only:-in the plan}" >&2
    exit 1
  fi
  echo "== results"
  cat "$work/results.txt"
  exit $status
fi

case $mode in
  --module) [ $# -ge 5 ] || usage ;;
  --netlist) [ $# -eq 4 ] || usage ;;
  *) usage ;;
esac
work=$1
top=$2
shift 2

# INPUTS
# eqcheck refuses inputs in its own folder and paths through links, so the
# inputs are copied one folder below a real working folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")

if [ "$mode" = "--netlist" ]; then
  # NETLIST AGAINST NETLIST
  # The router keeps every register and its name, so the two netlists are
  # compared register by register.
  cp "$1" "$work/in/net.v"
  cp "$2" "$work/in/golden.v"
  cat > "$work/job.yaml" <<JOB
input_paths: ['in/golden.v', 'in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
registers: paired
clock: ['clk']
JOB
else
  # MODULE AGAINST RTL
  net_top=$1
  cp "$2" "$work/in/net.v"
  filelist=$3
  shift 3
  lib_args=()
  for lib in "${libs[@]}"; do
    lib_args+=(--lib "$lib")
  done
  gatesyn ref --top "$top" "$@" "${lib_args[@]}" --blackbox "$macro" \
    -f "$filelist" -o "$work/in/ref.v" --findings "$work/in/findings.txt" > "$work/ref.log" 2>&1 || {
    tail -n 20 "$work/ref.log"
    exit 1
  }

  # The reset is named because, without it, no relation between the
  # registers of a unit is found. A module without the reset input (the
  # synchronizer) is proved from any power-up state instead.
  reset_lines=""
  if grep -Eq '^\s*input\s+rst_n\s*;' "$work/in/net.v"; then
    reset_lines=$'reset: {rst_n: 0}\nreset_cycles: 4'
  fi
  # An x of the RTL (a read past the end of an array at reduced sizes) may
  # take any value in the netlist, as in synthesis.
  golden_x=free
  if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt"; then
    golden_x=dont_care
  fi
  cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$net_top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
$reset_lines
JOB
fi

# BUDGETS
cat >> "$work/job.yaml" <<JOB
budget_wall_s: $wall_s
budget_rss_gb: ${EQUIV_MEM_GB:-12}
threads: ${EQUIV_THREADS:-4}
report_json: report.json
log_file: eqcheck.log
JOB

# PROOF
# Exit 0 is a proof. A difference, a time-out or no answer fails. The outer
# limit ends a run that overshoots its own wall budget, with exit 124.
cd "$work"
status=0
/usr/bin/time -f "eqcheck exit %x, wall %e s, peak memory %M kB" -o usage.txt \
  timeout --kill-after=60 $((wall_s + 300)) eqcheck --config job.yaml > eqcheck.out 2>&1 || status=$?
grep -m1 'Verdict' eqcheck.log | sed 's/.*Verdict: //' | cut -c1-200 || true
cat usage.txt
exit $status
