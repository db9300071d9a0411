#!/bin/bash
# Check the link protocol models
set -u
cd "$(dirname "$0")/../.."
out=build/murphi
mkdir -p "$out"
limit=${MODEL_TIMEOUT:-300}
pass=0
fail=0

for model in dv/murphi/ynk_link_*.m; do
  name=$(basename "$model" .m)
  echo "model $name: generating"
  if ! rumur --threads 2 --value-type int32_t --output "$out/$name.c" "$model" >"$out/$name.gen.log" 2>&1; then
    echo "FAIL $name: rumur did not generate the verifier"
    fail=$((fail + 1))
    continue
  fi

  echo "model $name: compiling"
  if ! cc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    echo "FAIL $name: the verifier did not compile"
    fail=$((fail + 1))
    continue
  fi

  echo "model $name: checking (limit ${limit}s)"
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1
  status=$?
  grep -E "states|rules fired" "$out/$name.log" | tail -2
  if [ $status -eq 124 ]; then
    echo "FAIL $name: time-out after ${limit}s"
    fail=$((fail + 1))
  elif [ $status -ne 0 ] || ! grep -q "No error found" "$out/$name.log" ||
    grep -q "hit 0 times" "$out/$name.log"; then
    echo "FAIL $name: see $out/$name.log"
    fail=$((fail + 1))
  else
    echo "PASS $name"
    pass=$((pass + 1))
  fi
done

echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
