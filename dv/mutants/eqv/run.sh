#!/usr/bin/env bash
# Run the equivalence proof of each named mutant row; fails if any proof fails or cannot run
set -u
cd "$(dirname "$0")/../../.."
export TMPDIR=/tmp
status=0
for id in "$@"; do
  dir="dv/mutants/eqv/$id"
  work="build/mutants/eqv/$id"
  rm -rf "$work"
  mkdir -p "$work"
  if ! python3 dv/mutants/eqv/make_gate.py "$id" "$work/gate.v"; then
    echo "RESULT eqv/$id FAIL mutant copy not made"
    status=1
    continue
  fi
  cp "$dir"/*.sv "$work"/
  while read -r source; do
    [ -n "$source" ] && cp "$source" "$work"/
  done < "$dir/sources"

  # an sby proof of a miter, or an eqy run on the module pair
  if [ -f "$dir/eqv.eqy" ]; then
    cp "$dir/eqv.eqy" "$work"/
    command=(eqy -f eqv.eqy)
  else
    cp "$dir/eqv.sby" "$work"/
    command=(sby -f eqv.sby)
  fi
  if (cd "$work" && timeout 1800 "${command[@]}" > proof.log 2>&1) &&
     grep -q "DONE (PASS" "$work/proof.log"; then
    echo "RESULT eqv/$id PASS $(grep -o 'Elapsed clock time.*' "$work/proof.log" | head -1)"
  else
    echo "RESULT eqv/$id FAIL see $work/proof.log: $(grep -E 'DONE|ERROR' "$work/proof.log" | tail -1)"
    status=1
  fi
done
exit $status
