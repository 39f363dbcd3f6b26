#!/usr/bin/env bash
# Test runner

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build=${BUILD:-build}/test
jobs=${JOBS:-$(nproc)}
mkdir -p "$build"

verilate() {
  local name=$1 list=$2 top=$3
  verilator --binary --timing --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv -f "$list" --top-module "$top" \
    -Mdir "$build/$name" -o sim -j 2 "${@:4}" >"$build/$name.build.log" 2>&1
}

# Tests listed in dv/known_failures.txt still run, but their failure is not counted
known() {
  grep -qE "^$1([[:space:]]|$)" dv/known_failures.txt 2>/dev/null
}

# Build every testbench
units=()
for list in dv/unit/*/tb.f; do
  [ -e "$list" ] || continue
  units+=("$(basename "$(dirname "$list")")")
done
echo "building ${#units[@]} unit testbenches and the top-level testbench"
for name in "${units[@]}"; do
  top=tb_$name
  [ -e "dv/unit/$name/top" ] && top=$(cat "dv/unit/$name/top")
  verilate "$name" "dv/unit/$name/tb.f" "$top" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
if [ -e dv/top/tb.f ]; then
  verilate top_u dv/top/tb.f tb_gfh_top_u &
fi
wait

# Run one test and record its verdict
run() {
  local id=$1 sim=$2
  shift 2
  local log="$build/$id.log"
  if [ ! -x "$sim" ]; then
    echo "no-build" >"$build/$id.result"
  elif timeout "${TEST_TIMEOUT:-600}" "$sim" +verilator+rand+reset+2 "$@" >"$log" 2>&1 \
    && ! grep -qE '^%(Error|Fatal)|[1-9][0-9]* failed' "$log" \
    && grep -qE ' [0-9]+ passed, 0 failed' "$log"; then
    echo "pass" >"$build/$id.result"
  else
    echo "fail" >"$build/$id.result"
  fi
}

# Start every run, a few at a time
ids=()
for name in "${units[@]}"; do
  ids+=("$name")
  run "$name" "$build/$name/sim" +verilator+seed+1 &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
if [ -e dv/top/tests.txt ]; then
  while read -r test seed _; do
    case "$test" in "" | \#*) continue ;; esac
    id="top_u.$test.${seed:-1}"
    ids+=("$id")
    run "$id" "$build/top_u/sim" "+test=$test" "+seed=${seed:-1}" "+verilator+seed+${seed:-1}" &
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  done <dv/top/tests.txt
fi
wait

# Report each run in order
passed=0
failed=0
known_failed=0
failures=()
for id in "${ids[@]}"; do
  verdict=$(cat "$build/$id.result" 2>/dev/null || echo "no-result")
  if [ "$verdict" = pass ]; then
    echo "pass  $id"
    passed=$((passed + 1))
    continue
  fi
  echo "FAIL  $id ($verdict, log $build/$id.log)"
  grep -E 'FAIL|Error|Fatal|failed' "$build/$id.log" 2>/dev/null | head -3 | sed 's/^/      /'
  if known "${id%.*}" || known "$id"; then
    echo "      listed in dv/known_failures.txt, not counted"
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
    failures+=("$id")
  fi
done

echo "known failures run: $known_failed"
[ "$failed" -eq 0 ] || echo "failing: ${failures[*]}"
echo "tests: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
