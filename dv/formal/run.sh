#!/usr/bin/env bash
# Formal proofs
set -u

root="$(cd "$(dirname "$0")/../.." && pwd)"
limit="${FORMAL_TIMEOUT:-1800}"
jobs="${FORMAL_JOBS:-2}"
mkdir -p "${FORMAL_BUILD:-${root}/build/formal}" || exit 1
out="$(cd "${FORMAL_BUILD:-${root}/build/formal}" && pwd)"

# Proof file and task of every run, longest first
# The router induction steps take about half as long with bitwuzla, which
# Debian does not package, so the same tasks run with yices where it is missing.
router_kind="kind"
router_ni_kind="ni_kind"
if ! command -v bitwuzla >/dev/null 2>&1; then
  router_kind="kind_yices"
  router_ni_kind="ni_kind_yices"
  echo "bitwuzla not found, so the router inductions run with yices"
fi
runs=(
  "ynk_formal_router.sby ${router_kind}"
  "ynk_formal_router.sby ${router_ni_kind}"
  "ynk_formal_link.sby bmc"
  "ynk_formal_link.sby failure"
  "ynk_formal_link.sby progress"
  "ynk_formal_link.sby kind"
)

# Put the 2x2 mesh first, because it is the longest task
# Set FORMAL_MESH=0 to leave it out of a local run.
skipped=0
if [ "${FORMAL_MESH:-1}" = "1" ]; then
  runs=("ynk_formal_mesh.sby bmc" "${runs[@]}")
else
  skipped=1
  echo "skipped ynk_formal_mesh_bmc (FORMAL_MESH=0)"
fi

# Fail at once when a tool is missing
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2; do
  if ! command -v "${tool}" >/dev/null 2>&1; then
    echo "FAIL formal: ${tool} not found"
    echo "0 passed, ${#runs[@]} failed"
    exit 1
  fi
done

# Paths in the proof files are relative to this folder
cd "${root}/dv/formal" || exit 1

# Run one proof and leave its verdict in a file
prove() {
  local sby_file="$1" task="$2" name="$3"
  local start code seconds verdict
  start=$(date +%s)
  timeout "${limit}" sby -f -d "${out}/${name}" "${sby_file}" "${task}" \
    >"${out}/${name}.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))

  # Only a finished run that reports PASS counts
  if [ "${code}" -eq 0 ] && grep -q "DONE (PASS" "${out}/${name}.log"; then
    verdict="PASS ${name} (${seconds} s)"
  elif [ "${code}" -eq 124 ]; then
    verdict="FAIL ${name} (timeout after ${seconds} s)"
  else
    verdict="FAIL ${name} (${seconds} s, see ${out}/${name}.log)"
  fi
  echo "${verdict}"
  echo "${verdict}" >"${out}/${name}.verdict"
}

# Start the runs, at most FORMAL_JOBS at a time
names=()
for run in "${runs[@]}"; do
  read -r sby_file task <<<"${run}"
  name="${sby_file%.sby}_${task}"
  names+=("${name}")
  rm -f "${out}/${name}.verdict"
  while [ "$(jobs -rp | wc -l)" -ge "${jobs}" ]; do
    wait -n
  done
  echo "running ${name} (limit ${limit} s)"
  prove "${sby_file}" "${task}" "${name}" &
done
wait

# Count verdicts, a missing one is a failure
passed=0
failed=0
for name in "${names[@]}"; do
  if grep -q "^PASS" "${out}/${name}.verdict" 2>/dev/null; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    [ -f "${out}/${name}.verdict" ] || echo "FAIL ${name} (no verdict)"
    grep -m 3 "asserted in frame\|Assert failed\|ERROR\|UNKNOWN" "${out}/${name}.log" 2>/dev/null
  fi
done

if [ "${skipped}" -gt 0 ]; then
  echo "${passed} passed, ${failed} failed, ${skipped} skipped"
else
  echo "${passed} passed, ${failed} failed"
fi
[ "${failed}" -eq 0 ] && [ "${passed}" -eq "${#runs[@]}" ]
