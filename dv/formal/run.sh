#!/usr/bin/env bash
# Formal proofs of the output and recovery properties

set -euo pipefail

build=${BUILD:-build}/formal
rtl=${FORMAL_RTL:-rtl}
limit=${FORMAL_LIMIT:-600}
only=${FORMAL_ONLY:-}
export TMPDIR=/tmp

# Property, its proof file, what it proves, the units it is proved on and its time limit in
# seconds. A property without a proof file has no proof yet and fails. The gap request proof
# spends about 200 s of a quiet host in one induction step, and took past 600 s beside the
# tests of CI, so it gets twice the limit.
proofs=(
  "1|merge_order|output order between recovery records|gfh_merge|$limit"
  "2|seq_once|every accepted message delivered once or dropped as a copy|gfh_seq|$limit"
  "3|rcv_bucket|token bucket, tick period and requests in flight|gfh_rcv|$limit"
  "4|seq_request|gap requested within GAP_WAIT + 16 cycles|gfh_seq_offer, gfh_seq|$((limit * 2))"
  "5|merge_switch|switch to cut-through|gfh_merge|$limit"
)

# Stage the RTL and the proof files in the build folder
rm -rf "$build"
mkdir -p "$build"
cp -r "$rtl" "$build/rtl"
cp dv/formal/*.sv dv/formal/*.sby dv/formal/*.f "$build/"
# Share the reset-state map of the mutant proofs
cp dv/mutants/equiv/reset_state.v "$build/"

failed=0
known=0
for row in "${proofs[@]}"; do
  IFS='|' read -r property name what units seconds_limit <<<"$row"
  [ -z "$only" ] || [ "$only" = "$name" ] || continue
  if [ -z "$name" ]; then
    echo "formal: property $property, $what: fail (no proof)"
    failed=1
    continue
  fi
  echo "formal: property $property, $what ($units), running $name.sby"
  start=$(date +%s)
  status=0
  (cd "$build" && timeout "$seconds_limit" sby -j 2 -f "$name.sby") >"$build/$name.log" 2>&1 ||
    status=$?
  seconds=$(($(date +%s) - start))

  # Every task must report PASS; a failure, an undecided proof or the time limit fails it
  verdict=pass
  if [ "$status" -eq 124 ]; then
    verdict="fail (undecided after $seconds_limit s)"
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
  if [ "$verdict" != pass ]; then
    # A proof listed in dv/known_failures.txt as formal.<name> is reported but not counted
    if grep -qE "^formal\.$name([[:space:]]|$)" dv/known_failures.txt 2>/dev/null; then
      echo "formal: property $property is listed in dv/known_failures.txt, not counted"
      known=$((known + 1))
    else
      failed=1
    fi
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "formal: FAILED"
  exit 1
fi
if [ "$known" -ne 0 ]; then
  echo "formal: passed, with $known failing proofs listed as known failures"
else
  echo "formal: all proofs passed"
fi
