#!/usr/bin/env bash
# Top-level testbench build and run
set -u

cd "$(dirname "$0")/../.."

MESH_X=${MESH_X:-8}
MESH_Y=${MESH_Y:-8}
SEED=${SEED:-1}
JOBS=${JOBS:-2}
TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
RTL_LIST=${RTL_LIST:-rtl/ynk_noc_top.f}
BUILD=${BUILD:-build/tb_${MESH_X}x${MESH_Y}}
KNOWN=dv/known_failures.txt
ALL_TESTS="smoke regs bursts errors coherence snoop backpressure device_order two_writers same_line
quota_two_part reconf_bcast reset_top reset_tile reset_ctrl stale_rsp partial_pkt lat_hop lat_corner uniform"

# Configuration case each test loads, checked before the test runs
case_of() {
  case "$1" in
    coherence) echo dv/tests/cases/four_quadrants.apb ;;
    quota_two_part | reconf_bcast) echo dv/tests/cases/two_part.apb ;;
    *) echo "" ;;
  esac
}

# Tests that load a case run on the 8x8 mesh only, and are named when left out
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  for name in $ALL_TESTS; do
    if [ -n "$(case_of "$name")" ] && [ "$MESH_X$MESH_Y" != 88 ]; then
      echo "not run on the ${MESH_X}x${MESH_Y} mesh: $name (its case is written for 8x8)"
    else
      tests+=("$name")
    fi
  done
fi

# Build once
echo "building the ${MESH_X}x${MESH_Y} testbench in $BUILD"
if [ ! -f "$RTL_LIST" ]; then
  echo "FAIL: build (file list $RTL_LIST missing)"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi
mkdir -p "$BUILD"
bind_files=${BIND_FILES-$(ls dv/bind/*.sv 2>/dev/null)}
if ! verilator --binary --timing --assert -Wno-fatal -Wno-WIDTH -Wno-TIMESCALEMOD -Wno-lint -Wno-style \
  -fno-inline -Irtl/include -Idv/tb -Idv/bind -j "$JOBS" -GMESH_X="$MESH_X" -GMESH_Y="$MESH_Y" \
  --top-module ynk_tb_top -Mdir "$BUILD" -o ynk_tb \
  -f "$RTL_LIST" dv/model/ynk_model_pkg.sv dv/tb/ynk_tb_if.sv dv/tb/ynk_tb_pkg.sv $bind_files \
  dv/tb/ynk_tb_top.sv >"$BUILD/build.log" 2>&1; then
  grep -E "%Error" "$BUILD/build.log" | head -20
  echo "FAIL: build (see $BUILD/build.log)"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

passed=0
failed=0
known=0
for name in "${tests[@]}"; do
  log="$BUILD/$name.log"
  reason=$(grep -E "^top:$name " "$KNOWN" 2>/dev/null | cut -d' ' -f2-)
  args=(+test="$name" +seed="$SEED" +verilator+seed+"$SEED" +verilator+rand+reset+2)
  ok=1
  echo "running $name"

  # Check the configuration before it is loaded
  cfg=$(case_of "$name")
  if [ -n "$cfg" ] && [ "$MESH_X$MESH_Y" != 88 ]; then
    echo "  the configuration cases are written for the 8x8 mesh"
    ok=0
  elif [ -n "$cfg" ]; then
    if ! python3 dv/config/ynk_cfgcheck.py "$cfg" >"$BUILD/$name.cfgcheck.log" 2>&1; then
      echo "  configuration check of $cfg failed or could not run"
      tail -3 "$BUILD/$name.cfgcheck.log" | sed 's/^/  /'
      ok=0
    fi
    args+=(+case="$cfg")
  fi

  if [ $ok -eq 1 ]; then
    timeout "$TEST_TIMEOUT" "$BUILD/ynk_tb" "${args[@]}" >"$log" 2>&1
    status=$?
    grep -E "ERROR|%Error|cycles per hop|cycles, budget|offered|first access" "$log" | head -8 | sed 's/^/  /'
    if [ $status -ne 0 ] || ! grep -q "^PASS: $name" "$log"; then ok=0; fi
    [ $status -eq 124 ] && echo "  timed out after $TEST_TIMEOUT s"
  fi

  if [ $ok -eq 1 ]; then
    passed=$((passed + 1))
    echo "PASS: $name"
    [ -n "$reason" ] && echo "  $name passes but is listed in $KNOWN"
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "KNOWN FAIL: $name ($reason)"
  else
    failed=$((failed + 1))
    echo "FAIL: $name"
  fi
done

[ $known -ne 0 ] && echo "$known known failing, listed in $KNOWN"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
