#!/usr/bin/env bash
# Synthesize one unit and time it
set -euo pipefail

unit=$1
name=$2
shift 2
repo=$(cd "$(dirname "$0")/.." && pwd)
out=${SYNTH_OUT:-$repo/build/synth}/$name
cores=${NUM_CORES:-2}
target=${FLOW_TARGET:-synth}

# Snapshot the sources so edits during the run do not leak in
echo "synth: $name: snapshot in $out"
rm -rf "$out"
mkdir -p "$out/src"
cp -r "$repo/rtl" "$repo/syn" "$out/src/"

# Run the flow, by default up to the synthesized netlist
echo "synth: $name: flow target $target ($unit/config.mk $*)"
if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$out/src/syn/$unit/config.mk" \
    WORK_HOME="$out/work" NUM_CORES="$cores" "$@" "$target" >"$out/flow.log" 2>&1; then
  tail -n 20 "$out/flow.log"
  echo "synth: $name: FAILED in the flow, see $out/flow.log"
  exit 1
fi

# Layout runs leave their own timing reports
if [ "$target" != synth ]; then
  echo "synth: $name: done, reports in $out/work/reports"
  exit 0
fi

# Time the netlist at the slow corner
netlist=$(ls "$out"/work/results/asap7/*/base/1_2_yosys.v)
top=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$out/src/syn/$unit/config.mk" "$@" print-DESIGN_NAME |
  sed -n 's/^DESIGN_NAME: //p')
echo "synth: $name: timing $top in $netlist"
STA_NETLIST=$netlist STA_TOP=$top \
  STA_SDC="$out/src/syn/constraint.sdc" \
  sta -no_init -exit "$out/src/syn/sta_synth.tcl" >"$out/sta.log" 2>&1 || {
  tail -n 20 "$out/sta.log"
  echo "synth: $name: FAILED in sta, see $out/sta.log"
  exit 1
}
grep -E '^(cells|flops) ' "$out/sta.log"
sed -n '/^== summary/,$p' "$out/sta.log"
echo "synth: $name: done"
