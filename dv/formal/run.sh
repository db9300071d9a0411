#!/usr/bin/env bash
# Formal proofs
set -u

root="$(cd "$(dirname "$0")/../.." && pwd)"
out="${root}/build/formal"
limit="${FORMAL_TIMEOUT:-420}"
mkdir -p "${out}"

# Paths in the proof files are relative to this folder
cd "${root}/dv/formal" || exit 1

# Proof file and task of every run
runs=(
  "ynk_formal_link.sby bmc"
  "ynk_formal_router.sby bmc"
)

passed=0
failed=0
for run in "${runs[@]}"; do
  read -r sby_file task <<<"${run}"
  name="${sby_file%.sby}_${task}"
  echo "running ${name} (limit ${limit} s)"
  start=$(date +%s)
  timeout "${limit}" sby -f -d "${out}/${name}" "${sby_file}" "${task}" \
    >"${out}/${name}.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))

  # Only a finished run that reports PASS counts
  if [ "${code}" -eq 0 ] && grep -q "DONE (PASS" "${out}/${name}.log"; then
    echo "PASS ${name} (${seconds} s)"
    passed=$((passed + 1))
  else
    if [ "${code}" -eq 124 ]; then
      echo "FAIL ${name} (timeout after ${seconds} s)"
    else
      echo "FAIL ${name} (${seconds} s, see ${out}/${name}.log)"
      grep -m 3 "Assert failed\|assertion\|ERROR" "${out}/${name}.log"
    fi
    failed=$((failed + 1))
  fi
done

echo "${passed} passed, ${failed} failed"
[ "${failed}" -eq 0 ]
