#!/usr/bin/env bash
# Mutant run

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
build=${BUILD:-build}/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$build"

# A row whose test does not pass on the design yet is listed in pending.txt and not run
pending() {
  grep -qE "^$1([[:space:]]|$)" dv/mutants/pending.txt 2>/dev/null
}

# Apply one row to a copy of the tree and run its test, the cycle watchdog included
mutate() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir="$build/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv "$dir/"
  if [ "$(sed -n "${line}p" "$dir/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')" != "$old" ]; then
    echo "gone" >"$dir/result"
    return
  fi
  python3 - "$dir/$file" "$line" "$old" "$new" <<'EOF'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new)
open(path, "w").write("\n".join(lines))
EOF
  local top list sim args=()
  if [ "$test" = top_u ]; then
    top=tb_gfh_top_u
    list=dv/top/tb.f
  else
    top=tb_$test
    list=dv/unit/$test/tb.f
  fi
  if ! (cd "$dir" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -Irtl -Idv -f "$list" --top-module "$top" -Mdir obj -o sim -j 2) >"$dir/build.log" 2>&1; then
    echo "no-build" >"$dir/result"
    return
  fi
  if [ "$test" = top_u ]; then
    while read -r name seed _; do
      case "$name" in "" | \#*) continue ;; esac
      args=("+test=$name" "+seed=${seed:-1}")
      if ! (cd "$dir" && timeout 600 obj/sim "${args[@]}") >"$dir/run.log" 2>&1 \
        || grep -qE '^%(Error|Fatal)|[1-9][0-9]* failed' "$dir/run.log"; then
        echo "killed" >"$dir/result"
        return
      fi
    done <dv/top/tests.txt
  elif ! (cd "$dir" && timeout 600 obj/sim +verilator+seed+1) >"$dir/run.log" 2>&1 \
    || grep -qE '^%(Error|Fatal)|[1-9][0-9]* failed' "$dir/run.log"; then
    echo "killed" >"$dir/result"
    return
  fi
  echo "survived" >"$dir/result"
}

# Run every row whose test passes on the design
ids=()
while IFS=$'\t' read -r id kind file line old new test; do
  [ "$id" = id ] && continue
  if pending "$test"; then
    echo "pend  $id ($test does not pass on the design yet)"
    continue
  fi
  ids+=("$id")
  mutate "$id" "$file" "$line" "$old" "$new" "$test" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done <dv/mutants/mutants.tsv
wait

killed=0
survived=0
for id in "${ids[@]}"; do
  result=$(cat "$build/$id/result" 2>/dev/null || echo "no-result")
  echo "$result  $id"
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    gone | no-build) ;;
    *)
      if grep -qE "^$id([[:space:]]|$)" dv/mutants/waived.txt 2>/dev/null; then
        echo "      waived in dv/mutants/waived.txt"
      else
        survived=$((survived + 1))
      fi
      ;;
  esac
done
echo "mutants: $killed passed, $survived failed"
[ "$survived" -eq 0 ]
