#!/bin/bash
# Tile NI AXI side unit tests, run from the repository root
set -u
out=${BUILD_DIR:-build/tni_axi}
seed=${SEED:-1}
status=0
mkdir -p "$out"

# Builds: table size, the RAM wrapper on the register-file macro model, and
# the reduced width of the layout (64-bit data, 192-bit flits)
for build in ${BUILDS:-64 16 64macro}; do
  entries=${build%%[a-z]*}
  extra=""
  case "$build" in
    *macro) extra="-DYNK_RAM_MACRO dv/unit/tni_axi/fakeregfile_64x64.sv" ;;
    *narrow) extra="-DTB_DATA_WIDTH=64 -DTB_FLIT_WIDTH=192" ;;
  esac
  obj=$out/obj$build
  echo "building testbench $build"
  if ! verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style ${VFLAGS:-} \
      -DTB_ENTRIES=$entries $extra -f dv/unit/tni_axi/tb_tni_axi.f --top-module tb_tni_axi \
      -Mdir "$obj" -o tb > "$out/build$build.log" 2>&1; then
    echo "FAIL build $build (see $out/build$build.log)"
    status=1
    continue
  fi
  cover=()
  [ -n "${COVER_DIR:-}" ] && cover=(+verilator+coverage+file+"$COVER_DIR/tni_axi$build.dat")
  "$obj/tb" +seed=$seed "${cover[@]}" | tee "$out/run$build.log"
  if ! grep -q "^[0-9]* passed, 0 failed$" "$out/run$build.log"; then
    status=1
  fi
done
exit $status
