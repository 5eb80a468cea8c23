#!/usr/bin/env bash
# Run every SymbiYosys proof under dv/formal
#
# Usage: dv/scripts/formal_run.sh [name ...]
# A proof passes only when sby ends with DONE (PASS). A failed, undecided or
# timed-out proof, or one that cannot start, is a failure.
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"

out="build/formal"
limit="${FORMAL_TIMEOUT:-600}"
mkdir -p "$out"

passed=0
failed=0

for tool in sby yosys yosys-smtbmc bitwuzla yices-smt2; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

mapfile -t proofs < <(ls dv/formal/*/*.sby 2>/dev/null)
if [ "${#proofs[@]}" -eq 0 ]; then
  echo "formal: no proofs found"
  echo "0 passed, 1 failed"
  exit 1
fi

for sby_file in "${proofs[@]}"; do
  name="$(basename "$sby_file" .sby)"
  if [ "$#" -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  echo "formal: $name: running"
  start=$SECONDS
  log="$out/$name.log"
  timeout --kill-after=10 "$limit" sby -f -d "$out/$name" "$sby_file" >"$log" 2>&1
  status=$?

  # Name the kind of proof from the log
  if grep -q "successful proof by k-induction" "$log"; then
    kind="unbounded, k-induction"
  elif grep -q "mode bmc" "$sby_file"; then
    kind="bounded, depth $(awk '/^[^#]*depth [0-9]/ {print $NF; exit}' "$sby_file")"
  else
    kind="$(grep -m 1 -o 'summary: .*' "$log" | cut -c10-80)"
  fi

  if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$log"; then
    echo "formal: $name: PASS ($kind) in $((SECONDS - start)) s"
    passed=$((passed + 1))
  else
    result="$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -c7-)"
    if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
      result="TIMEOUT after ${limit} s"
    fi
    echo "formal: $name: FAIL (${result:-no result}, log $log) in $((SECONDS - start)) s"
    grep -E "failed assertion|ERROR" "$log" | head -n 5
    failed=$((failed + 1))
  fi
done

echo "formal: $SECONDS s in all"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
