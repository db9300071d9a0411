#!/usr/bin/env bash
# Coverage run
set -u
cd "$(dirname "$0")/../.."

OUT=${BUILD:-build/coverage}
JOBS=${JOBS:-2}
COVER_FLAGS="--coverage-line --coverage-user --coverage-per-instance"
OPT_FLAGS="-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0"
VERILATE=(verilator --binary --timing --assert -j "$JOBS" -Wno-fatal -Wno-lint -Wno-style $COVER_FLAGS $OPT_FLAGS)
ROUTER_BINDS="dv/bind/ynk_formal_router_chk.sv dv/bind/ynk_formal_bind.sv"
LINK_BINDS="dv/bind/ynk_formal_link_chk.sv dv/bind/ynk_formal_link_bind.sv"

# Unit runs: name, top module, build arguments, run arguments
UNITS=(
  "alloc|tb_alloc|-f dv/unit/alloc/tb_alloc.f|"
  "router_small|tb_router|-f dv/unit/router/tb_router.f $ROUTER_BINDS dv/bind/ynk_cover_router.sv dv/bind/ynk_cover_link.sv -GVC_DEPTH=2 -GFW=64|"
  "link|tb_link|-f dv/unit/link/tb_link.f $LINK_BINDS dv/bind/ynk_cover_link.sv|+verilator+seed+1"
  "cfg|tb_cfg|-f dv/unit/cfg/tb_cfg.f dv/bind/ynk_cover_cfg.sv|"
  "xni_small|tb_xni|-f dv/unit/xni/tb_xni.f dv/bind/ynk_cover_xni.sv -GXNI_ENTRIES=8 -GVC_DEPTH=2|"
  "tni|ynk_tile_ni_tb|-f dv/unit/tni/ynk_tile_ni_tb.f dv/bind/ynk_cover_tni.sv dv/bind/ynk_cover_tni_axi.sv|"
  "tni_axi|tb_tni_axi|-DTB_ENTRIES=16 -f dv/unit/tni_axi/tb_tni_axi.f dv/bind/ynk_cover_tni_axi.sv|+seed=1"
)

failed=0
start=$SECONDS
rm -rf "$OUT/data"
mkdir -p "$OUT/data"

# Build and run each unit testbench
for unit in "${UNITS[@]}"; do
  IFS='|' read -r name top build_args run_args <<<"$unit"
  echo "coverage: building $name"
  if ! "${VERILATE[@]}" $build_args --top-module "$top" -Mdir "$OUT/$name" -o tb >"$OUT/$name.build.log" 2>&1; then
    grep -E "%Error" "$OUT/$name.build.log" | head -5
    echo "coverage: FAIL build $name (see $OUT/$name.build.log)"
    failed=$((failed + 1))
    continue
  fi

  echo "coverage: running $name"
  "$OUT/$name/tb" $run_args +verilator+coverage+file+"$OUT/data/$name.dat" >"$OUT/$name.run.log" 2>&1
  status=$?
  grep -E "passed, .* failed" "$OUT/$name.run.log" | tail -1 | sed 's/^/  /'
  if [ $status -ne 0 ] || ! grep -qE "^[0-9]+ passed, 0 failed" "$OUT/$name.run.log"; then
    echo "coverage: FAIL run $name (exit $status, see $OUT/$name.run.log)"
    failed=$((failed + 1))
  fi
  echo "coverage: $name done at $((SECONDS - start)) s"
done

# Run the 2x2 top level with its own known-failure list
echo "coverage: building and running the 2x2 top level"
if ! MESH_X=2 MESH_Y=2 JOBS="$JOBS" BUILD="$OUT/top" COVER_DIR="$OUT/data" \
  VFLAGS="$COVER_FLAGS" MAKE_VARS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" bash dv/tb/run.sh >"$OUT/top.run.log" 2>&1; then
  echo "coverage: FAIL top level (see $OUT/top.run.log)"
  failed=$((failed + 1))
fi
grep -E "passed, .* failed" "$OUT/top.run.log" | tail -1 | sed 's/^/  /'
echo "coverage: top level done at $((SECONDS - start)) s"

# Merge and report
echo "coverage: merging $(ls "$OUT"/data/*.dat 2>/dev/null | wc -l) data files"
if ! verilator_coverage --write "$OUT/merged.dat" "$OUT"/data/*.dat >"$OUT/merge.log" 2>&1; then
  echo "coverage: FAIL merge (see $OUT/merge.log)"
  exit 1
fi
verilator_coverage --annotate "$OUT/annotated" --annotate-min 1 "$OUT/merged.dat" >/dev/null 2>&1
python3 dv/coverage/report.py "$OUT/merged.dat" --runs "$OUT/data" --expect alloc router_small link cfg \
  xni_small tni tni_axi --expect-top "$OUT/top.run.log" --missed "$OUT/missed.txt" >"$OUT/report.txt"
status=$?
cat "$OUT/report.txt"
[ $status -eq 0 ] || failed=$((failed + 1))

echo "coverage: finished in $((SECONDS - start)) s"
[ $failed -eq 0 ]
