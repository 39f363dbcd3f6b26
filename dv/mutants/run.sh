#!/usr/bin/env bash
# Mutant run

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build_root=${BUILD:-build}
case "$build_root" in /*) ;; *) build_root=$root/$build_root ;; esac
build=$build_root/mutants
jobs=${JOBS:-$(nproc)}
slots=$(((jobs + 1) / 2))
table=dv/mutants/mutants.tsv
mkdir -p "$build"

# Share compiled objects with make test. ccache reuses an object only for identical
# C++ input, so a mutant recompiles every file its changed line reaches.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$build_root/ccache}
fi

# Build and run as dv/run_tests.sh does, with its coverage flags so that ccache can share the
# objects. A test is a unit testbench name, or top_u or top_t followed by a top-level test
# name and an optional seed (top_u.reg_counters, top_u.random.3).
bench() {
  echo "${1%%.*}"
}

verilate() {
  local dir=$1 bench=$2 list top
  case "$bench" in
    top_u) list=dv/top/tb.f top=tb_gfh_top_u ;;
    top_t) list=dv/top_t/tb.f top=tb_gfh_top_t ;;
    *)
      list=dv/unit/$bench/tb.f
      top=tb_$bench
      [ -e "dv/unit/$bench/top" ] && top=$(cat "dv/unit/$bench/top")
      ;;
  esac
  (cd "$dir" && verilator --binary --timing --assert --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv --coverage-line --coverage-user \
    dv/coverage/coverage.vlt -f "$list" --top-module "$top" -Mdir obj -o sim -j 2) \
    >"$dir/build.log" 2>&1
}

# Run one test in a built copy, with its log in out. A top-level test takes an optional
# cycle limit for its watchdog.
simulate() {
  local dir=$1 test=$2 limit=$3 out=$4 cycles=${5:-} name seed=1 extra=()
  [ -n "$cycles" ] && extra=("+max_cycles=$cycles")
  case "$test" in
    top_u.* | top_t.*)
      name=${test#*.}
      if [[ "$name" == *.* ]]; then
        seed=${name##*.}
        name=${name%.*}
      fi
      (cd "$dir" && timeout "$limit" obj/sim +verilator+rand+reset+2 "+test=$name" \
        "+seed=$seed" "+verilator+seed+$seed" "+pcap_dir=$out" \
        "+verilator+coverage+file+$out/coverage.dat" "${extra[@]}") >"$out/run.log" 2>&1
      ;;
    *)
      (cd "$dir" && timeout "$limit" obj/sim +verilator+rand+reset+2 +verilator+seed+1 \
        "+verilator+coverage+file+$out/coverage.dat") >"$out/run.log" 2>&1
      ;;
  esac
}

# Only a failed check, an assertion or the testbench watchdog kills a mutant. A time-out,
# a simulator error or a run without its closing line does not.
verdict() {
  local log=$1 status=$2
  if [ "$status" -eq 124 ]; then
    echo "timeout"
  elif grep -qE '[1-9][0-9]* failed' "$log" \
    || { [ "$status" -ne 0 ] && grep -qE '^%Fatal|[Aa]ssertion .*failed' "$log"; }; then
    echo "killed"
  elif [ "$status" -ne 0 ]; then
    echo "error"
  elif grep -qE ' [0-9]+ passed, 0 failed' "$log"; then
    echo "survived"
  else
    echo "no-verdict"
  fi
}

# Rows of a test listed in pending.txt wait until that test passes
pending() {
  grep -qE "^$1([[:space:]]|$)" dv/mutants/pending.txt 2>/dev/null
}

# Find the old text by content. Follow the line from the commit that drew the row where git
# can, and otherwise take the copy of the text nearest the line the table gives.
plant() {
  python3 - "$@" <<'EOF'
import difflib
import subprocess
import sys

path, file, line, old, new, row = sys.argv[1:7]
line = int(line)
flat = lambda text: " ".join(text.split())
lines = open(path).read().split("\n")


def git(*args):
    return subprocess.run(["git", *args], capture_output=True, text=True).stdout


index = None
commit = git("log", "--reverse", "--format=%H", "-S", row + "\t", "--", "dv/mutants/mutants.tsv")
commit = commit.split()
drawn = git("show", f"{commit[0]}:{file}").split("\n") if commit else []
if line <= len(drawn) and flat(drawn[line - 1]) == flat(old):
    blocks = difflib.SequenceMatcher(None, drawn, lines, autojunk=False).get_matching_blocks()
    for start, target, size in blocks:
        if start <= line - 1 < start + size:
            index = target + line - 1 - start
found = [i for i, text in enumerate(lines) if flat(text) == flat(old)]
if not found:
    sys.exit(3)
if index not in found:
    index = min(found, key=lambda i: abs(i + 1 - line))
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
open(path, "w").write("\n".join(lines))
print(index + 1)
EOF
}

# Prove a surviving mutant equivalent to the design with its own eqy or sby file. The proof
# reads the unchanged RTL from gold/ and the mutated copy from rtl/. Only a proof that passes
# counts, and a failed, undecided or timed-out one fails the row.
prove() {
  local dir=$1 id=$2 limit=$3 tool status
  tool=eqy
  [ -e "dv/mutants/equiv/$id.eqy" ] || tool=sby
  cp -r rtl "$dir/gold"
  cp dv/mutants/equiv/* "$dir/"
  (cd "$dir" && timeout "$limit" "$tool" -j 2 -f "$id.$tool") >"$dir/proof.log" 2>&1
  status=$?
  if [ "$status" -eq 124 ]; then
    echo "proof-timeout"
  elif [ "$status" -eq 0 ] && { [ -e "$dir/$id/PASS" ] || grep -q '^PASS' "$dir/$id/status" 2>/dev/null; }; then
    echo "equivalent"
  else
    echo "proof-failed"
  fi
}

# Keep a finished copy's logs and verdict and free its disk: a full disk would turn every
# later build into a no-build
tidy() {
  rm -rf "$1/obj" "$1/rtl" "$1/dv" "$1/gold" "$1/coverage.dat"
}

# Apply one row to a copy of the tree and run the test it names
mutate() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 limit=$7 cycles=$8
  local dir=$build/$id at status
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv "$dir/"
  if ! at=$(plant "$dir/$file" "$file" "$line" "$old" "$new" "$id"); then
    echo "gone" >"$dir/result"
    return
  fi
  echo "$at" >"$dir/line"
  if ! verilate "$dir" "$(bench "$test")"; then
    echo "no-build" >"$dir/result"
    tidy "$dir"
    return
  fi
  simulate "$dir" "$test" "$limit" "$dir" "$cycles"
  status=$?
  verdict "$dir/run.log" "$status" >"$dir/result"
  if [ "$(cat "$dir/result")" = survived ] && compgen -G "dv/mutants/equiv/$id.[es][qb]y" >/dev/null; then
    prove "$dir" "$id" "${PROOF_TIMEOUT:-1800}" >"$dir/result"
  fi
  tidy "$dir"
}

throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$slots" ]; do wait -n; done
}

# Read the rows of every test that has joined
ids=()
tests=()
declare -A row
while IFS=$'\t' read -r id kind file line old new test _; do
  case "$id" in "" | \#* | id) continue ;; esac
  if pending "$test"; then
    echo "held  $id ($test is listed in dv/mutants/pending.txt)"
    continue
  fi
  ids+=("$id")
  row[$id]="$file"$'\t'"$line"$'\t'"$old"$'\t'"$new"$'\t'"$test"
  [[ " ${tests[*]} " == *" $test "* ]] || tests+=("$test")
done <"$table"
echo "mutants: ${#ids[@]} rows of ${#tests[@]} tests (${tests[*]})"

# Build each testbench once on the unchanged design
benches=()
for test in "${tests[@]}"; do
  [[ " ${benches[*]} " == *" $(bench "$test") "* ]] || benches+=("$(bench "$test")")
done
for name in "${benches[@]}"; do
  (
    dir=$build/base/$name
    rm -rf "$dir"
    mkdir -p "$dir"
    cp -r rtl dv "$dir/"
    verilate "$dir" "$name" && touch "$dir/built"
  ) &
  throttle
done
wait

# Check each test on the unchanged design first, and time it
for test in "${tests[@]}"; do
  (
    dir=$build/base/$(bench "$test")
    out=$build/base/run/$test
    rm -rf "$out"
    mkdir -p "$out"
    if [ -e "$dir/built" ]; then
      start=$SECONDS
      simulate "$dir" "$test" "${MUTANT_TIMEOUT:-1800}" "$out"
      verdict "$out/run.log" $? >"$out/result"
      echo $((SECONDS - start)) >"$out/seconds"
    else
      echo "no-build" >"$out/result"
      echo 0 >"$out/seconds"
    fi
  ) &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait
for name in "${benches[@]}"; do tidy "$build/base/$name"; done
base_failed=0
declare -A limit watchdog
for test in "${tests[@]}"; do
  result=$(cat "$build/base/run/$test/result")
  seconds=$(cat "$build/base/run/$test/seconds")
  if [ "$result" = survived ]; then
    echo "base  $test passes on the unchanged design in $seconds s"
  else
    echo "base  $test does not pass on the unchanged design ($result, log $build/base/run/$test)"
    base_failed=1
  fi
  # Allow ten times the unchanged run, and at least two minutes, before a time-out
  limit[$test]=${MUTANT_TIMEOUT:-$((seconds * 10 > 120 ? seconds * 10 : 120))}

  # Set the watchdog of a top-level test to ten times the cycles of the unchanged run, and
  # at least 100,000. A mutant that hangs a register access is then caught by the watchdog
  # rather than by the time-out, which comes long before the default of 2,000,000 cycles.
  watchdog[$test]=
  if [[ "$test" == top_[ut].* ]]; then
    cycles=$(grep -oE '^\[[0-9]+\]' "$build/base/run/$test/run.log" | tail -1 | tr -d '[]')
    cycles=$((${cycles:-0} * 10))
    watchdog[$test]=$((cycles > 100000 ? cycles : 100000))
  fi
done
if [ "$base_failed" -ne 0 ]; then
  echo "mutants: a test fails on the unchanged design, so its mutants cannot be judged"
  echo "mutants: 0 passed, ${#ids[@]} failed"
  exit 1
fi

# Run every row, a few at a time, each against its own test. Rows with an equivalence proof
# take longest, then the top-level rows, so they start first.
order=()
for id in "${ids[@]}"; do compgen -G "dv/mutants/equiv/$id.[es][qb]y" >/dev/null && order+=("$id"); done
for id in "${ids[@]}"; do
  [[ " ${order[*]} " == *" $id "* ]] || [[ "${row[$id]}" != *$'\t'top_[ut].* ]] || order+=("$id")
done
for id in "${ids[@]}"; do [[ " ${order[*]} " == *" $id "* ]] || order+=("$id"); done
for id in "${order[@]}"; do
  IFS=$'\t' read -r file line old new test <<<"${row[$id]}"
  mutate "$id" "$file" "$line" "$old" "$new" "$test" "${limit[$test]}" "${watchdog[$test]}" &
  throttle
done
wait

# Report each row, with any waiver and its reason
waivers=$(grep -cE '^M[0-9]+[[:space:]]+[^[:space:]]' dv/mutants/waived.txt 2>/dev/null)
if [ "${waivers:-0}" -gt 2 ]; then
  echo "mutants: dv/mutants/waived.txt holds $waivers waivers, more than two"
  exit 1
fi
killed=0
failed=0
known=0
for id in "${ids[@]}"; do
  IFS=$'\t' read -r file line old new test <<<"${row[$id]}"
  result=$(cat "$build/$id/result" 2>/dev/null || echo "no-result")
  at=$(cat "$build/$id/line" 2>/dev/null || echo "$line")
  place="$file:$at"
  [ "$at" = "$line" ] || place="$place (moved from $line)"
  printf '%-10s %s  %s  %s\n' "$result" "$id" "$test" "$place"
  case "$result" in
    killed | equivalent)
      killed=$((killed + 1))
      ;;
    gone)
      echo "           the old text is no longer in $file, so the row leaves the table"
      failed=$((failed + 1))
      ;;
    *)
      reason=$(grep -E "^$id[[:space:]]" dv/mutants/waived.txt 2>/dev/null | sed -E 's/^[^[:space:]]+[[:space:]]+//')
      if [ -n "$reason" ] && [ "$result" = survived ]; then
        echo "           waived: $reason"
        killed=$((killed + 1))
      elif [ "$result" = survived ] && grep -qE "^mutant\.$id[[:space:]]" dv/known_failures.txt; then
        echo "           listed in dv/known_failures.txt, not counted"
        known=$((known + 1))
      else
        echo "           log $build/$id"
        for log in build run proof; do
          [ -s "$build/$id/$log.log" ] && tail -n 3 "$build/$id/$log.log" | sed 's/^/           | /'
        done
        failed=$((failed + 1))
      fi
      ;;
  esac
done
echo "mutants: $known survivors listed as known failures"
echo "mutants: $killed passed, $failed failed"
[ "$failed" -eq 0 ]
