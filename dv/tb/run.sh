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
KNOWN_SUITE=${KNOWN_SUITE:-top}
# Longest first, so that the 8x8 runs with TEST_JOBS in parallel end together
ALL_TESTS="reconf_load reconf_abort router_dead router_dead_edge router_hb_stop link_fail_mid link_silent
tree_repart tree_renumber tree_pairs tree_pairs_path tree_tile_reset uniform uniform_noise reset_split fuse_part
isolation_seed1 isolation_seed2 isolation_seed3
mixed_load reconf_exclude xni_exclude retry_repartition garbage fuse_one fuse_two fuse_commit lat_corner
smoke regs bursts errors coherence snoop backpressure device_order two_writers same_line same_line_reset
quota_two_part reconf_bcast reconf_snoop snoop_fair mem_hot mem_busy grant_late reset_top reset_tile reset_ctrl reset_status reset_last reset_one_cycle epoch_short_reset event_clear stale_rsp partial_pkt partial_pkt_open reset_tile_held reset_ctrl_rsp lat_hop
bcast_opposing bcast_cross fault_log grant_reclaim first_access reconf_snoop_cross mem_far mrsp_behind_mreq
reset_during_repartition snoop_split_fault"

# Configuration case each test loads, checked before the test runs
needs_case() {
  case "$1" in
    coherence | quota_two_part | reconf_bcast | reconf_snoop | reconf_snoop_cross | isolation | reconf_load | reconf_abort | retry_repartition | tree_*) return 0 ;;
    reset_during_repartition) return 0 ;;
    garbage | fuse_part | router_dead | router_dead_edge | router_hb_stop | link_fail_mid | link_silent) return 0 ;;
    snoop_split_fault) return 0 ;;
    *) return 1 ;;
  esac
}

case_of() {
  case "$MESH_X$MESH_Y:$1" in
    88:coherence) echo dv/tests/cases/four_quadrants.apb ;;
    88:quota_two_part | 88:reconf_bcast | 88:reconf_snoop | 88:isolation | 88:reconf_load | 88:reconf_abort | 88:retry_repartition | 88:garbage | 88:reset_during_repartition)
      echo dv/tests/cases/two_part.apb
      ;;
    44:quota_two_part | 44:reconf_bcast | 44:reconf_snoop | 44:isolation | 44:reconf_load | 44:reconf_abort | 44:retry_repartition | 44:garbage | 44:reset_during_repartition)
      echo dv/tests/cases/two_part_4x4.apb
      ;;
    88:fuse_part) echo dv/tests/cases/two_part_fused.apb ;;
    22:fuse_part) echo dv/tests/cases/two_part_fused_2x2.apb ;;
    44:fuse_part) echo dv/tests/cases/two_part_fused_4x4.apb ;;
    88:router_dead | 88:router_hb_stop) echo dv/tests/cases/bypass_router_3_3.apb ;;
    88:router_dead_edge) echo dv/tests/cases/bypass_router_7_5.apb ;;
    88:link_fail_mid | 88:link_silent) echo dv/tests/cases/bypass_link_3_3_4_3.apb ;;
    88:snoop_split_fault) echo dv/tests/cases/bypass_link_3_3_3_4.apb ;;
    44:snoop_split_fault) echo dv/tests/cases/bypass_link_1_1_1_2_4x4.apb ;;
    22:snoop_split_fault) echo dv/tests/cases/bypass_link_0_0_0_1_2x2.apb ;;
    44:link_fail_mid | 44:link_silent) echo dv/tests/cases/bypass_link_1_1_2_1_4x4.apb ;;
    22:router_dead | 22:router_hb_stop) echo dv/tests/cases/bypass_router_1_0_2x2.apb ;;
    22:router_dead_edge) echo dv/tests/cases/bypass_router_1_1_2x2.apb ;;
    22:link_fail_mid) echo dv/tests/cases/bypass_link_0_0_1_0_2x2.apb ;;
    22:link_silent) echo dv/tests/cases/bypass_link_0_0_0_1_2x2.apb ;;
    22:quota_two_part | 22:reconf_bcast | 22:reconf_snoop | 22:isolation | 22:reconf_load | 22:reconf_abort | 22:retry_repartition | 22:garbage | 22:reset_during_repartition)
      echo dv/tests/cases/two_rows_2x2.apb
      ;;
    88:reconf_snoop_cross) echo dv/tests/cases/two_part.apb,dv/tests/cases/default.apb ;;
    44:reconf_snoop_cross) echo dv/tests/cases/two_part_4x4.apb,dv/tests/cases/default_4x4.apb ;;
    22:reconf_snoop_cross) echo dv/tests/cases/two_rows_2x2.apb,dv/tests/cases/default_2x2.apb ;;
    88:tree_pairs) echo dv/tests/cases/snake.apb ;;
    88:tree_pairs_path | 88:tree_tile_reset) echo dv/tests/cases/path13.apb ;;
    88:tree_repart) echo dv/tests/cases/two_part.apb,dv/tests/cases/path13.apb ;;
    88:tree_renumber) echo dv/tests/cases/two_part.apb,dv/tests/cases/path13.apb,dv/tests/cases/path13_renum.apb ;;
    22:tree_pairs | 22:tree_tile_reset) echo dv/tests/cases/tree_2x2.apb ;;
    22:tree_pairs_path) echo dv/tests/cases/tree_rows_2x2.apb ;;
    22:tree_repart) echo dv/tests/cases/two_rows_2x2.apb,dv/tests/cases/tree_rows_2x2.apb ;;
    22:tree_renumber) echo dv/tests/cases/two_rows_2x2.apb,dv/tests/cases/tree_rows_2x2.apb,dv/tests/cases/tree_2x2.apb ;;
    *) echo "" ;;
  esac
}

# Check the cases of a test, comma separated, with the configuration checker at this mesh size
check_case() {
  python3 - "$1" "$MESH_X" "$MESH_Y" <<'CHECK'
import sys
sys.path.insert(0, "dv/config")
import ynk_cfgcheck
failed = 0
for path in sys.argv[1].split(","):
    mesh, config = ynk_cfgcheck.load_apb(path, int(sys.argv[2]), int(sys.argv[3]))
    errors = ynk_cfgcheck.check(mesh, config)
    for error in errors[:10]:
        print("error: %s" % error)
    print("FAIL" if errors else "PASS", path)
    failed += bool(errors)
sys.exit(1 if failed else 0)
CHECK
}

# Busiest channel of a test's routes, in thousandths of a flit per cycle for each flit offered
# per node, with the share of line requests in its load (fuse_part none, mixed_load a fifth,
# the uniform load of the reconfiguration tests a sixteenth)
peak_of() {
  python3 - "$1" "$2" "$MESH_X" "$MESH_Y" <<'PEAK'
import sys
sys.path.insert(0, "dv/config")
import ynk_cfgcheck
import ynk_config
path, share, size_x, size_y = sys.argv[1], float(sys.argv[2]), int(sys.argv[3]), int(sys.argv[4])
if path:
    mesh, config = ynk_cfgcheck.load_apb(path, size_x, size_y)
else:
    mesh = ynk_config.Mesh(size_x, size_y)
    config = ynk_config.reset_config(mesh)
router, port, flits = ynk_cfgcheck.heaviest(ynk_cfgcheck.mix_load(mesh, config, 1.0, share))
x, y = mesh.coord(router)
print("+peak_link=%d +peak_at=(%d,%d)%s" % (round(1000 * flits), x, y, ynk_cfgcheck.NAME[port].replace(" ", "_")))
PEAK
}

# An entry NAME_seedN runs test NAME with seed N, so that seeds of one test run side by side
test_of() {
  if [[ $1 =~ ^(.+)_seed([0-9]+)$ ]]; then echo "${BASH_REMATCH[1]}"; else echo "$1"; fi
}
seed_of() {
  if [[ $1 =~ _seed([0-9]+)$ ]]; then echo "${BASH_REMATCH[1]}"; else echo "$SEED"; fi
}

# Tests left out are named: those without a case for this mesh size, the noise test without
# the noisy channel build, and on the 2x2 mesh the isolation seeds after the first, which
# would triple the time of that test in CI
tests=("$@")
if [ ${#tests[@]} -eq 0 ]; then
  for name in $ALL_TESTS; do
    if needs_case "$(test_of "$name")" && [ -z "$(case_of "$(test_of "$name")")" ]; then
      echo "not run on the ${MESH_X}x${MESH_Y} mesh: $name (no configuration case for this size)"
    elif [ "$name" = uniform_noise -o "$name" = reset_split ] && [ "${NOISE:-0}" != 1 ]; then
      echo "not run: $name (needs the noisy channel build, NOISE=1)"
    elif [ "$MESH_X$MESH_Y" = 22 ] && [[ $name =~ ^isolation_seed[23]$ ]]; then
      echo "not run on the 2x2 mesh: $name (name it to run it)"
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

# Swap the link channel for the noisy model, as the mesh testbench does
rtl_list=$RTL_LIST
noise_flags=()
NOISE_PERIOD=${NOISE_PERIOD:-10000}
if [ "${NOISE:-0}" = 1 ]; then
  echo "  with the noisy channel model, one bit error per $NOISE_PERIOD words on every link"
  rtl_list=$BUILD/noisy.f
  sed 's#^rtl/mesh/ynk_channel\.v$#dv/mesh/ynk_channel.sv#' "$RTL_LIST" >"$rtl_list"
  if ! grep -q '^dv/mesh/ynk_channel.sv$' "$rtl_list"; then
    echo "FAIL: build (no rtl/mesh/ynk_channel.v line in $RTL_LIST to replace)"
    echo "0 passed, ${#tests[@]} failed"
    exit 1
  fi
  noise_flags=(-DYNK_TB_NOISE)
fi
# Compile the run-once construction code at -O0 at every size, and meshes above 4x4 with
# lighter C++ optimization, which keeps the 8x8 build within 15 minutes and 12 GB
opt_flags=(OPT_SLOW=-O0)
LIGHT_OPT=${LIGHT_OPT:-$([ $((MESH_X * MESH_Y)) -gt 16 ] && echo 1 || echo 0)}
if [ "$LIGHT_OPT" = 1 ]; then
  echo "  with C++ optimization -O1, and -O0 for construction code"
  opt_flags=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)
fi
opt_flags+=(${MAKE_VARS:-})
# Verilate, then compile in a separate step, so that Verilator's memory is freed before
# the compile jobs start
build_start=$SECONDS
if ! verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-WIDTH -Wno-TIMESCALEMOD -Wno-lint -Wno-style \
  -fno-inline -Irtl/include -Idv/tb -Idv/bind -j "$JOBS" -GMESH_X="$MESH_X" -GMESH_Y="$MESH_Y" ${VFLAGS:-} \
  "${noise_flags[@]}" --top-module ynk_tb_top -Mdir "$BUILD" -o ynk_tb \
  -f "$rtl_list" dv/model/ynk_model_pkg.sv dv/tb/ynk_tb_if.sv dv/tb/ynk_fault_inject.sv dv/tb/ynk_tb_pkg.sv $bind_files \
  dv/tb/ynk_tb_top.sv >"$BUILD/build.log" 2>&1 \
  || ! make -C "$BUILD" -f Vynk_tb_top.mk -j "$JOBS" "${opt_flags[@]}" >>"$BUILD/build.log" 2>&1; then
  grep -E "%Error" "$BUILD/build.log" | head -20
  echo "FAIL: build (see $BUILD/build.log)"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi
echo "  built in $((SECONDS - build_start)) s"

# Run one test and leave its verdict in $BUILD/$name.verdict
run_one() {
  local name=$1 log="$BUILD/$1.log" cfg flit_period status peak ok=1
  local test seed
  test=$(test_of "$name")
  seed=$(seed_of "$name")
  local args=(+test="$test" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2)
  [ -n "${COVER_DIR:-}" ] && args+=(+verilator+coverage+file+"$COVER_DIR/top_$name.dat")
  rm -f "$BUILD/$name.verdict"

  # Check the configuration before it is loaded
  cfg=$(case_of "$test")
  # Split packets by replays often enough for the short resets to meet them
  flit_period=$NOISE_PERIOD
  [ "$test" = reset_split ] && flit_period=${SPLIT_NOISE_PERIOD:-150}
  [ "${NOISE:-0}" = 1 ] && args+=(+ynk_flit_err="$flit_period" +ynk_sb_err="$NOISE_PERIOD")
  if needs_case "$test" && [ -z "$cfg" ]; then
    echo "  no configuration case for the ${MESH_X}x${MESH_Y} mesh"
    ok=0
  elif [ -n "$cfg" ]; then
    if ! check_case "$cfg" >"$BUILD/$name.cfgcheck.log" 2>&1; then
      echo "  configuration check of $cfg failed or could not run"
      tail -3 "$BUILD/$name.cfgcheck.log" | sed 's/^/  /'
      ok=0
    fi
    args+=(+case="$cfg")
  fi

  # Cap the load of the tests whose routes cannot carry the target
  local share=""
  [ "$test" = fuse_part ] && share=0
  [ "$test" = mixed_load ] && share=0.2
  [ "$test" = reconf_load -o "$test" = reconf_abort ] && share=0.0625
  if [ $ok -eq 1 ] && [ -n "$share" ]; then
    if peak=$(peak_of "$cfg" "$share" 2>"$BUILD/$name.peak.log"); then
      echo "  $peak"
      args+=($peak)
    else
      echo "  the configuration checker could not give the busiest channel"
      ok=0
    fi
  fi

  if [ $ok -eq 1 ]; then
    timeout "$TEST_TIMEOUT" "$BUILD/ynk_tb" "${args[@]}" >"$log" 2>&1
    status=$?
    grep -E "ERROR|%Error|busiest channel|cycles per hop|cycles, budget|offered|first access|change .*limit|spread .* over|damaged|backlog|replays|latency of|by RECONF_CYCLES|mean wait|far to nearest" "$log" | head -12 | sed 's/^/  /'
    if [ $status -ne 0 ] || ! grep -q "^PASS: $test" "$log"; then ok=0; fi
    [ $status -eq 124 ] && echo "  timed out after $TEST_TIMEOUT s"
  fi
  echo $ok >"$BUILD/$name.verdict"
}

# Run TEST_JOBS tests at a time, each reporting when it ends
TEST_JOBS=${TEST_JOBS:-1}
running=0
for name in "${tests[@]}"; do
  echo "running $name"
  if [ "$TEST_JOBS" -le 1 ]; then
    run_one "$name"
  else
    (run_one "$name" >"$BUILD/$name.summary" 2>&1; echo "finished $name"; cat "$BUILD/$name.summary") &
    running=$((running + 1))
    if [ $running -ge "$TEST_JOBS" ]; then
      wait -n
      running=$((running - 1))
    fi
  fi
done
wait

# Count the verdicts, a missing one as a failure
passed=0
failed=0
known=0
for name in "${tests[@]}"; do
  reason=$(grep -E "^$KNOWN_SUITE:$name " "$KNOWN" 2>/dev/null | cut -d' ' -f2-)
  ok=$(cat "$BUILD/$name.verdict" 2>/dev/null || echo 0)
  if [ "$ok" = 1 ]; then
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

# Report the spread of the isolation figure alone over the seeds that ran, which is not judged
for load in "coherence only" "coherence and memory"; do
  figures=$(for name in "${tests[@]}"; do
    [ "$(test_of "$name")" = isolation ] || continue
    grep -h "isolation, seed [0-9]*, $load," "$BUILD/$name.log" 2>/dev/null | tail -1
  done | sed -E 's/.*seed ([0-9]+),.* alone ([0-9.]+),.*/\1 \2/')
  [ "$(echo "$figures" | grep -c .)" -ge 2 ] || continue
  echo "$figures" | awk -v load="$load" '{ seeds = seeds " " $1; value[NR] = $2; sum += $2 }
    END { low = high = value[1]
          for (i = 2; i <= NR; i++) { if (value[i] < low) low = value[i]; if (value[i] > high) high = value[i] }
          printf "isolation, %s: partition 0 alone over seeds%s from %.5f to %.5f, spread %.2f%% (reported, not judged)\n",
                 load, seeds, low, high, 100 * (high - low) / (sum / NR) }'
done

[ $known -ne 0 ] && echo "$known known failing, listed in $KNOWN"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
