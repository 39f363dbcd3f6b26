#!/usr/bin/env bash
# Formal proofs of the output and recovery properties

set -euo pipefail

build=${BUILD:-build}/formal
rtl=${FORMAL_RTL:-rtl}
limit=${FORMAL_LIMIT:-600}
only=${FORMAL_ONLY:-}
export TMPDIR=/tmp

# Property, its proof file and the units it is proved on
proofs=(
  "3|rcv_bucket|token bucket, tick period and requests in flight|gfh_rcv"
)

# Stage the RTL and the proof files in the build folder
rm -rf "$build"
mkdir -p "$build"
cp -r "$rtl" "$build/rtl"
cp dv/formal/*.sv dv/formal/*.sby dv/formal/*.v "$build/"

failed=0
for row in "${proofs[@]}"; do
  IFS='|' read -r property name what units <<<"$row"
  [ -z "$only" ] || [ "$only" = "$name" ] || continue
  echo "formal: property $property, $what ($units), running $name.sby"
  start=$(date +%s)
  status=0
  (cd "$build" && timeout "$limit" sby -j 2 -f "$name.sby") >"$build/$name.log" 2>&1 || status=$?
  seconds=$(($(date +%s) - start))

  # Every task must report PASS; a failure, an undecided proof or the time limit fails it
  verdict=pass
  if [ "$status" -eq 124 ]; then
    verdict="fail (timed out after $limit s)"
  else
    tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' "dv/formal/$name.sby")
    for task in ${tasks:-""}; do
      dir="$build/$name${task:+_$task}"
      if ! grep -q '^PASS' "$dir/status" 2>/dev/null; then
        verdict="fail (${task:-proof}: $(cut -d' ' -f1 "$dir/status" 2>/dev/null || echo no status))"
        break
      fi
    done
    [ "$status" -eq 0 ] || [ "$verdict" != pass ] || verdict="fail (sby exit $status)"
  fi
  echo "formal: property $property, $what: $verdict in $seconds s"
  [ "$verdict" = pass ] || failed=1
done

if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED"
  exit 1
fi
echo "formal: all proofs passed"
