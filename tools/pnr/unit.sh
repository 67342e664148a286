#!/usr/bin/env bash
# Synthesis, layout and equivalence of one unit: unit.sh UNIT BUILD_DIR [all|layout|eq]
set -u

unit=$1
build=$(realpath -m "$2")
steps=${3:-all}
root=$(pwd)
cores=${PNR_CORES:-4}
limit=${PNR_LIMIT_S:-2400}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
laypnr=${LAYPNR:-$(command -v laypnr)}
config=$root/syn/pnr/config.mk
work=$build/$unit
syn=$work/syn
results=$work/results/asap7/$unit/base
reports=$work/reports/asap7/$unit/base
summary=$work/summary.txt

mkdir -p "$work"
export DESIGN_NAME=$unit
start=$(date +%s)

note() {
  echo "$1 $2" >> "$summary"
}

# The proof alone, on a unit laid out before with the layout step; its lines go after the
# layout's in the summary, where the later of two keys counts
if [ "$steps" = eq ]; then
  if [ ! -f "$summary" ]; then
    echo "no layout summary in $summary"
    exit 1
  fi
  layout_s=$(awk '$1 == "total_s" { value = $2 } END { print value + 0 }' "$summary")
  start=$((start - layout_s))
fi

if [ "$steps" != eq ]; then
rm -f "$summary"

# Synthesis with the unit's constraints, reset untimed
make --no-print-directory -C "$root" tools-synth TOP="$unit" FILELIST=rtl/lk_ifu.f \
  SDC_FILE=syn/pnr/unit_synth.sdc SYN_DIR="$syn" SYNTH_THREADS="$cores" \
  > "$work/synth.out" 2>&1
note synth_status $?
note synth_estimate "\"$(grep -o 'FLOW-040\] .*' "$syn/synth.log" | head -1)\""
note synth_s $(($(date +%s) - start))

# Layout under the stock flow, from the netlist as it is, in clean folders
# because the flow's make does not see a change of settings
rm -rf "$work/results" "$work/logs" "$work/reports" "$work/objects"
flow_start=$(date +%s)
timeout --foreground "$limit" make -C "$work" -f "$flow_home/Makefile" \
  DESIGN_CONFIG="$config" DESIGN_NAME="$unit" \
  SYNTH_NETLIST_FILES="$syn/out/net.v" \
  OPENROAD_EXE="$laypnr" NUM_CORES="$cores" CTS_ARGS="${PNR_CTS_ARGS:-}" \
  POST_FINAL_REPORT_TCL="$root/tools/pnr/signoff.tcl" \
  finish > "$work/flow.log" 2>&1
note flow_status $?
note flow_s $(($(date +%s) - flow_start))

if [ -f "$reports/signoff.txt" ]; then
  cat "$reports/signoff.txt" >> "$summary"
fi
route_log=$work/logs/asap7/$unit/base/5_2_route.log
last_count=$(grep -o 'Number of violations = [0-9]*' "$route_log" 2>/dev/null | tail -1 | grep -o '[0-9]*$')
if [ -f "$results/5_route.odb" ] && [ -n "$last_count" ]; then
  note route_drc "$last_count"
else
  note route_drc none
fi

if [ "$steps" = layout ]; then
  note eq_status pending
  note total_s $(($(date +%s) - start))
  cat "$summary"
  exit 0
fi
fi

# Equivalence of the routed netlist with the RTL, inputs one folder below the job
eq_start=$(date +%s)
eq=$work/eq
rm -rf "$eq"
mkdir -p "$eq/in"
if [ -f "$results/6_final.v" ]; then
  cp "$results/6_final.v" "$eq/in/routed.v"
  make --no-print-directory -C "$root" tools-eqcheck-routed TOP="$unit" FILELIST=rtl/lk_ifu.f \
    SYN_DIR="$syn" EQ_DIR="$eq" EQ_THREADS="${PNR_EQ_THREADS:-2}" > "$work/eq.out" 2>&1
  note eq_status $?
else
  note eq_status none
fi
note eq_s $(($(date +%s) - eq_start))
note total_s $(($(date +%s) - start))
cat "$summary"
