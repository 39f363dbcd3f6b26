#!/usr/bin/env bash
# Test runner

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
build_root=${BUILD:-build}
case "$build_root" in /*) ;; *) build_root=$root/$build_root ;; esac
build=$build_root/test
jobs=${JOBS:-$(nproc)}
slots=$(((jobs + 1) / 2))
coverage=$build/coverage
mkdir -p "$build" "$coverage"
rm -rf "$build"/*.result "$build"/*.built "$build"/requests_* "$coverage"/*

# Every build records line, branch and cover point coverage of the RTL for make coverage.
# The control file comes first so that it can turn coverage off for the testbench files.
cover_flags=(--coverage-line --coverage-user dv/coverage/coverage.vlt)

# Share compiled objects between testbenches and with make mutants. ccache reuses an
# object only for identical C++ input.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$build_root/ccache}
fi

verilate() {
  local name=$1 list=$2 top=$3
  rm -f "$build/$name/sim"
  verilator --binary --timing --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv "${cover_flags[@]}" -f "$list" \
    --top-module "$top" -Mdir "$build/$name" -o sim -j 2 "${@:4}" >"$build/$name.build.log" 2>&1
}

built() {
  if verilate "$@"; then
    echo "built $1"
  else
    echo "$1 does not build (log $build/$1.build.log)"
  fi
  touch "$build/$1.built"
}

# Tests listed in dv/known_failures.txt still run, but their failure is not counted
known() {
  grep -qE "^$1([[:space:]]|$)" dv/known_failures.txt 2>/dev/null
}

# Tests that simulate longest, started first and given a longer wall-clock limit
long=" catchup r4_double_loss_catchup random_reset random_all r3_low_rate_switchover random shuffled_answers_pace ordered_answers_pace catchup_shuffled_answers ordered_answers_large "

# Run one test and record its verdict
run() {
  local id=$1 sim=$2
  shift 2
  local log="$build/$id.log"
  local name=${id#*.}
  local limit=${TEST_TIMEOUT:-600}
  # Give the long runs three times the wall-clock limit, since a loaded host can take past ten
  # minutes to simulate their million cycles. The cycle watchdog of each test still bounds them.
  [[ "$long" == *" ${name%.*} "* ]] && limit=$((3 * limit))
  if [ ! -x "$sim" ]; then
    echo "no-build" >"$build/$id.result"
  elif timeout "$limit" "$sim" +verilator+rand+reset+2 \
    "+verilator+coverage+file+$coverage/$id.dat" "$@" >"$log" 2>&1 \
    && ! grep -qE '^%(Error|Fatal)|[1-9][0-9]* failed' "$log" \
    && grep -qE ' [0-9]+ passed, 0 failed' "$log"; then
    echo "pass" >"$build/$id.result"
  else
    echo "fail" >"$build/$id.result"
  fi
  echo "ran $id"
}

# Build the top-level testbenches first, since they take longest, then each unit testbench
# followed by its run. The store testbench builds for about ten minutes, so it starts first.
units=()
for list in dv/unit/gfh_store/tb.f dv/unit/*/tb.f; do
  [ -e "$list" ] || continue
  name=$(basename "$(dirname "$list")")
  [[ " ${units[*]} " == *" $name "* ]] || units+=("$name")
done
echo "building ${#units[@]} unit testbenches and the top-level testbenches, $jobs jobs"
# Top-level testbench of each build: name, folder and top module
tops=("top_u dv/top tb_gfh_top_u" "top_t dv/top_t tb_gfh_top_t")
top_builds=()
for entry in "${tops[@]}"; do
  read -r top dir module <<<"$entry"
  [ -e "$dir/tb.f" ] || continue
  built "$top" "$dir/tb.f" "$module" &
  top_builds+=($!)
done
ids=()
for name in "${units[@]}"; do
  ids+=("$name")
  top=tb_$name
  [ -e "dv/unit/$name/top" ] && top=$(cat "dv/unit/$name/top")
  (built "$name" "dv/unit/$name/tb.f" "$top"
    run "$name" "$build/$name/sim" +verilator+seed+1) &
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do wait -n; done
done

# Run every top-level test once its testbench is built. The longest runs start first, so
# that none of them is left to run alone at the end, and so do the listed known failures,
# since a hang runs until the cycle watchdog stops it.
for pid in "${top_builds[@]}"; do wait "$pid" 2>/dev/null; done
first=()
later=()
for entry in "${tops[@]}"; do
  read -r top dir module <<<"$entry"
  [ -e "$dir/tests.txt" ] || continue
  while read -r test seed _; do
    case "$test" in "" | \#*) continue ;; esac
    id="$top.$test.${seed:-1}"
    ids+=("$id")
    if [[ "$long" == *" $test "* ]] || known "$top.$test" || known "$id"; then
      first+=("$id")
    else
      later+=("$id")
    fi
  done <"$dir/tests.txt"
done
for id in "${first[@]}" "${later[@]}"; do
  top=${id%%.*}
  test=${id#*.}
  seed=${test##*.}
  test=${test%.*}
  run "$id" "$build/$top/sim" "+test=$test" "+seed=$seed" "+verilator+seed+$seed" \
    "+pcap_dir=$build" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait

# Decode the request captures of the top-level runs with tshark
if [ -e dv/top/tests.txt ]; then
  id=top_u.decode_requests
  ids+=("$id")
  if dv/top/decode_requests.sh "$build" >"$build/$id.log" 2>&1; then
    echo "pass" >"$build/$id.result"
  else
    echo "fail" >"$build/$id.result"
  fi
fi

# Check the register header against the register tables of the specification
id=sw.check_regs
ids+=("$id")
if dv/sw/check_regs.sh "$build" >"$build/$id.log" 2>&1; then
  echo "pass" >"$build/$id.result"
else
  echo "fail" >"$build/$id.result"
fi

# List the simulation runs whose coverage make coverage merges
for id in "${ids[@]}"; do
  case "$id" in top_u.decode_requests | sw.*) ;; *) echo "$id $(cat "$build/$id.result" 2>/dev/null)" ;; esac
done >"$coverage/runs.txt"

# Report each run in order
passed=0
failed=0
known_failed=0
failures=()
for id in "${ids[@]}"; do
  verdict=$(cat "$build/$id.result" 2>/dev/null || echo "no-result")
  if [ "$verdict" = pass ]; then
    echo "pass  $id"
    if known "${id%.*}" || known "$id"; then
      echo "      listed in dv/known_failures.txt but passes, so its row should go"
    fi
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
