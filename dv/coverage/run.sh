#!/usr/bin/env bash
# Coverage merge and report
set -u
cd "$(dirname "$0")/../.."

OUT=${BUILD:-build/coverage}
RESULTS=build/results
SUITES=("$@")
[ ${#SUITES[@]} -gt 0 ] || SUITES=(alloc router_small link cfg xni_small tni tni_axi top)
failed=0
start=$SECONDS

# Check that every measured suite ran to a verdict, which may name listed known failures
expect=()
for suite in "${SUITES[@]}"; do
  verdict=$(cut -d' ' -f1 "$RESULTS/$suite.txt" 2>/dev/null)
  echo "coverage: suite $suite ${verdict:-has no result}"
  case "$suite:$verdict" in
    *:PASS | *:KNOWN) ;;
    *) failed=$((failed + 1)) ;;
  esac
  case "$suite" in
    top) ;;
    tni_axi) expect+=(tni_axi64 tni_axi16 tni_axi64macro) ;;
    *) expect+=("$suite") ;;
  esac
done

# Merge the data that the suites left
mkdir -p "$OUT"
echo "coverage: merging $(ls "$OUT"/data/*.dat 2>/dev/null | wc -l) data files"
if ! verilator_coverage --write "$OUT/merged.dat" "$OUT"/data/*.dat >"$OUT/merge.log" 2>&1; then
  echo "coverage: FAIL merge (see $OUT/merge.log)"
  exit 1
fi
rm -rf "$OUT/annotated"
verilator_coverage --annotate "$OUT/annotated" --annotate-min 1 "$OUT/merged.dat" >/dev/null 2>&1

# Report against the threshold, the exclusions and the cover points
python3 dv/coverage/report.py "$OUT/merged.dat" --runs "$OUT/data" --expect "${expect[@]}" \
  --expect-top "$RESULTS/top.log" --missed "$OUT/missed.txt" >"$OUT/report.txt"
status=$?
cat "$OUT/report.txt"
[ $status -eq 0 ] || failed=$((failed + 1))

echo "coverage: finished in $((SECONDS - start)) s"
[ $failed -eq 0 ]
