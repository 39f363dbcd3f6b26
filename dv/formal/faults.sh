#!/usr/bin/env bash
# Planted faults against the proofs

set -euo pipefail

build=${BUILD:-build}/formal_faults
only=${FORMAL_ONLY:-}
rm -rf "$build"
mkdir -p "$build"

missed=0
index=0
while IFS='|' read -r name file expression; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  index=$((index + 1))
  [ -z "$only" ] || [ "$only" = "$name" ] || continue
  copy="$build/$index"
  mkdir -p "$copy"
  cp -r rtl "$copy/rtl"

  # Plant the fault and make sure it changed the file
  sed -i "$expression" "$copy/rtl/$file"
  if cmp -s "rtl/$file" "$copy/rtl/$file"; then
    echo "faults: $index $name: the fault $expression no longer applies"
    missed=1
    continue
  fi

  # Run the proof on the copy, which must fail
  if BUILD="$copy" FORMAL_RTL="$copy/rtl" FORMAL_ONLY="$name" dv/formal/run.sh >"$copy/run.log" 2>&1; then
    echo "faults: $index $name: $expression survived"
    missed=1
  else
    echo "faults: $index $name: $expression found ($(grep -o 'fail ([^)]*)' "$copy/run.log" | head -n 1))"
  fi
done <dv/formal/faults.txt

[ "$missed" -eq 0 ] && echo "faults: every planted fault was found" || { echo "faults: FAILED"; exit 1; }
