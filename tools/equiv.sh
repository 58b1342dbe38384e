#!/bin/bash
set -euo pipefail

usage() {
  echo "usage: $0 WORK TOP NETLIST STAGES FILELIST [-G NAME=VALUE ..]" >&2
  echo "       $0 --netlist WORK TOP NETLIST GOLDEN_NETLIST" >&2
  exit 2
}

against_netlist=0
if [ "${1:-}" = "--netlist" ]; then
  against_netlist=1
  shift
  [ $# -eq 4 ] || usage
else
  [ $# -ge 5 ] || usage
fi
work=$1
top=$2
netlist=$3
shift 3

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeram7_64x256.lib"
)
lib_list=$(printf "'%s', " "${libs[@]}")
wall_s=${EQUIV_WALL_S:-3600}

# INPUTS
# eqcheck refuses inputs in its own folder and paths through links, so the
# inputs are copied one folder below a real working folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"

if [ $against_netlist -eq 1 ]; then
  # NETLIST AGAINST NETLIST
  # The router keeps every register and its name, so the two netlists are
  # compared register by register.
  cp "$1" "$work/in/golden.v"
  cat > "$work/job.yaml" <<JOB
input_paths: ['in/golden.v', 'in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
registers: paired
clock: ['clk']
JOB
else
  # NETLIST AGAINST RTL
  stages=$1
  filelist=$2
  shift 2
  cp -r "$(realpath "$stages")" "$work/in/stages"
  lib_args=()
  for lib in "${libs[@]}"; do
    lib_args+=(--lib "$lib")
  done
  gatesyn ref --top "$top" "$@" "${lib_args[@]}" --blackbox fakeram7_64x256 \
    -f "$filelist" -o "$work/in/ref.v" --findings "$work/in/findings.txt"

  # The reset is named because the reset synchronizer's output register has
  # no partner of its own in the reference, and without it no relation
  # between the registers is found.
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
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 4
hints: ['in/stages']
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
  timeout --kill-after=60 $((wall_s + 300)) eqcheck --config job.yaml || status=$?
cat usage.txt
exit $status
