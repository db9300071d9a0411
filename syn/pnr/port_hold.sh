#!/usr/bin/env bash
# Port hold check on the platform's gcd
set -euo pipefail

work=${1:?usage: port_hold.sh <work folder>}
repo=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$work"
work=$(cd "$work" && pwd)

# Place gcd and build its clock tree under this SDC, with no timing repair
# after the tree, so the hold figures are those of the unrepaired paths.
echo "port_hold: gcd to clock tree in $work"
cp "$repo/syn/constraint.sdc" "$work/constraint.sdc"
cat >"$work/config.mk" <<CONFIG
include \$(FLOW_HOME)/designs/asap7/gcd/config.mk
export SDC_FILE = $work/constraint.sdc
export SKIP_CTS_REPAIR_TIMING = 1
CONFIG
if ! make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$work/config.mk" WORK_HOME="$work/flow" \
    NUM_CORES="${NUM_CORES:-2}" cts >"$work/flow.log" 2>&1; then
  tail -n 20 "$work/flow.log"
  echo "port_hold: FAILED in the flow, see $work/flow.log"
  exit 1
fi
odb=$work/flow/results/asap7/gcd/base/4_cts.odb

# Time one corner with a given neighbour insertion delay
run_sta() {
  HOLD_LIBS=$1 HOLD_ODB=$odb HOLD_SDC=$work/constraint.sdc YNK_CLK_INSERTION=$2 \
    openroad -no_init -no_splash -exit "$repo/syn/pnr/port_hold.tcl" >"$work/sta_$1_$2.log" 2>&1 || {
    tail -n 20 "$work/sta_$1_$2.log"
    echo "port_hold: FAILED in sta, see $work/sta_$1_$2.log"
    exit 1
  }
}

# Read a figure from an STA log, failing when it is missing
figure() {
  local value
  value=$(sed -n "$2" "$1" | head -n 1)
  if ! [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    echo "port_hold: FAILED, no figure for '$2' in $1"
    exit 1
  fi
  echo "$value"
}

status=0
printf '%-7s %10s %14s %14s %12s\n' corner insertion "hold at 0" "hold at tree" endpoints
for corner in SS FF; do
  # Measure the tree, then time the ports against an ideal neighbour and
  # against a neighbour behind a tree of the same minimum insertion delay
  run_sta "$corner" 0
  insertion=$(figure "$work/sta_${corner}_0.log" 's/^ *\([0-9.]*\) *network latency.*/\1/p')
  ideal=$(figure "$work/sta_${corner}_0.log" 's/^ *\(-\?[0-9.]*\) *slack.*/\1/p')
  run_sta "$corner" "$insertion"
  tree=$(figure "$work/sta_${corner}_${insertion}.log" 's/^ *\(-\?[0-9.]*\) *slack.*/\1/p')
  endpoints=$(figure "$work/sta_${corner}_${insertion}.log" 's/^hold_endpoints \([0-9]*\)/\1/p')
  printf '%-7s %10s %14s %14s %12s\n' "$corner" "$insertion" "$ideal" "$tree" "$endpoints"

  # Check that the neighbour's latency alone moves the worst input hold slack
  if ! awk -v a="$ideal" -v b="$tree" -v l="$insertion" 'BEGIN { d = b - a - l; exit !(d < 1 && d > -1) }'; then
    echo "port_hold: FAILED at $corner, the slack moved by $(awk -v a="$ideal" -v b="$tree" 'BEGIN { print b - a }') ps"
    status=1
  fi
done

[ $status -eq 0 ] && echo "port_hold: PASS" || echo "port_hold: FAILED"
exit $status
