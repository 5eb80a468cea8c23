#!/usr/bin/env bash
# Run the drawn mutants against their tests
#
# Usage: dv/scripts/mutants_run.sh [id ...]
# Each row of dv/mutants/mutants.tsv whose unit is listed in
# dv/mutants/units_in_ci.txt is applied to a copy of rtl/ and dv/ under
# build/mutants/<id>/ and its test is run there. A failing test kills the
# mutant. A build error, a changed line or a wall-clock time-out is no kill,
# and a row whose old text is no longer in its file is reported as line gone
# and fails the run. Every test named by a row is first run unchanged in
# build/mutants/baseline/, or taken from a make test pass on the same sources.
# A row marked equivalent is proved again with its eqy or sby file from
# dv/mutants/equivalence/, where @GOLD@ and @GATE@ stand for the repository
# and the mutated copy. A waived row is counted, not run. A row marked
# survives is a known test weakness listed in the known issues: it is run,
# and its survival is reported and counted apart without failing the run.
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"

table="${MUTANT_TABLE:-dv/mutants/mutants.tsv}"
units="${MUTANT_UNITS:-dv/mutants/units_in_ci.txt}"
out="build/mutants"
cores="$(nproc 2>/dev/null || echo 2)"
# Run one mutant per processor, each builds with one job and simulates on one thread
jobs="${MUTANT_JOBS:-$(( cores > 2 ? cores : 2 ))}"
limit="${MUTANT_TIMEOUT:-600}"
proof_limit="${MUTANT_PROOF_TIMEOUT:-1800}"
proofs="${MUTANT_PROOFS:-dv/mutants/equivalence}"

# Copy the sources that a test reads into a scratch folder
make_copy() {
  local dir="$1"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv "$dir/"
}

# Print one field of a table row by id
row_field() {
  local id="$1" column="$2"
  awk -F'\t' -v id="$id" -v column="$column" '
    /^#/ { next }
    $1 == "id" { for (i = 1; i <= NF; i++) index_of[$i] = i; next }
    $1 == id { print $(index_of[column]) }' "$table"
}

# Run one test in a folder and print its outcome word
run_in() {
  local dir="$1" test="$2" log="$3" status
  (cd "$dir" && BUILD_JOBS=1 BUILD_GROUPS=0 timeout --kill-after=20 "$limit" \
    bash dv/scripts/run_test.sh "$test") >"$log" 2>&1
  status=$?
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "timeout"
  elif grep -q "TEST FAILED (build error)" "$log"; then
    echo "no-build"
  elif grep -q "TEST FAILED (pre_run.sh failed)" "$log"; then
    echo "cannot-run"
  elif [ "$status" -eq 0 ]; then
    echo "passed"
  else
    echo "failed"
  fi
}

# Run the unchanged test once
run_baseline() {
  local test="$1" dir status_file
  dir="$out/baseline/$1"
  mkdir -p "$dir"

  # Take a pass of make test from this tree when no source changed since
  status_file="build/test/$test.status"
  if [ -f "$status_file" ] && [ "$(cat "$status_file")" = "0" ] &&
    [ -z "$(find rtl dv -type f -newer "$status_file" -print -quit)" ]; then
    echo "passed" >"$dir/result"
    echo "mutants: baseline $test: passed in make test on the same sources"
    return
  fi

  make_copy "$dir"
  run_in "$dir" "$test" "$dir/test.log" >"$dir/result"
  echo "mutants: baseline $test: $(cat "$dir/result")"
}

# Apply one mutant to a copy and run its test
run_mutant() {
  local id="$1" dir file line old new test outcome start
  dir="$out/$id"
  file="$(row_field "$id" file)"
  line="$(row_field "$id" line)"
  old="$(row_field "$id" old)"
  new="$(row_field "$id" new)"
  test="$(row_field "$id" test)"
  start=$SECONDS
  make_copy "$dir"

  # Replace the line only if it still holds the drawn text
  if ! python3 - "$dir/$file" "$line" "$old" "$new" <<'EOF'; then
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
if number > len(lines) or lines[number - 1].strip() != old:
    # Follow a line that only moved, when its text is still there exactly once
    places = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
    if len(places) != 1:
        sys.exit(1)
    print(f"moved from line {number} to line {places[0]}")
    number = places[0]
text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
EOF
    echo "line gone" >"$dir/result"
    echo "mutants: $id: line gone, the drawn text is not in $file"
    return
  fi

  # Prove an equivalent mutant again instead of running its test
  if [[ "$(row_field "$id" status)" == equivalent* ]]; then
    prove_equivalent "$id" "$dir"
    return
  fi

  outcome="$(run_in "$dir" "$test" "$dir/test.log")"
  case "$outcome" in
    failed)
      echo "killed" >"$dir/result"
      grep -m 1 -E "TEST FAILED|%Error|%Fatal|ssertion" "$dir/test.log" | cut -c1-100 >"$dir/reason"
      ;;
    passed) echo "survived" >"$dir/result" ;;
    *) echo "$outcome" >"$dir/result" ;;
  esac
  echo "mutants: $id: $test: $(cat "$dir/result") in $((SECONDS - start)) s"
}

# Run the equivalence proof of a mutant on its copy
prove_equivalent() {
  local id="$1" dir="$2" proof tool status
  proof="$(ls "$proofs/$id".eqy "$proofs/$id".sby 2>/dev/null | head -n 1)"
  if [ -z "$proof" ]; then
    echo "no-proof" >"$dir/result"
    echo "mutants: $id: no equivalence proof found"
    return
  fi
  tool="eqy"
  if [[ "$proof" == *.sby ]]; then
    tool="sby"
  fi
  sed "s|@GOLD@|$root|g; s|@GATE@|$root/$dir|g" "$proof" >"$dir/$(basename "$proof")"
  timeout --kill-after=10 "$proof_limit" "$tool" -f -d "$dir/proof" "$dir/$(basename "$proof")" \
    >"$dir/proof.log" 2>&1
  status=$?
  if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$dir/proof.log"; then
    echo "equivalent" >"$dir/result"
  else
    echo "not-proved" >"$dir/result"
  fi
  echo "mutants: $id: $tool: $(cat "$dir/result")"
}

case "${1:-}" in
  --baseline)
    run_baseline "$2"
    exit 0
    ;;
  --mutant)
    run_mutant "$2"
    exit 0
    ;;
esac

for needed in "$table" "$units"; do
  if [ ! -f "$needed" ]; then
    echo "mutants: $needed not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
for tool in verilator python3 timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "mutants: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
mkdir -p "$out"

# Select the rows of units whose tests run in CI
mapfile -t in_ci < <(grep -v -E '^\s*(#|$)' "$units" | awk '{print $1}')
selected=()
waived=()
later=()
while IFS=$'\t' read -r id file line old new kind unit test status choice; do
  if [ "$#" -gt 0 ] && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  if [[ " ${in_ci[*]} " != *" $unit "* ]]; then
    later+=("$id")
  elif [[ "$status" == waived* ]]; then
    waived+=("$id")
  else
    selected+=("$id")
  fi
done < <(awk -F'\t' '!/^#/ && $1 != "id"' "$table")

mapfile -t tests < <(for id in "${selected[@]}"; do
  if [[ "$(row_field "$id" status)" != equivalent* ]]; then
    row_field "$id" test
  fi
done | sort -u)
echo "mutants: ${#selected[@]} rows to run in ${#tests[@]} tests, ${#waived[@]} waived, ${#later[@]} wait for their units"

# Compile the copies through the cache that make test fills (run_test.sh), so
# that a mutant recompiles only the generated files its changed line touches
if command -v ccache >/dev/null; then
  export CCACHE_DIR="${CCACHE_DIR:-$root/build/ccache}"
  export CCACHE_BASEDIR="$root"
  ccache --zero-stats >/dev/null 2>&1
  echo "mutants: compiling through ccache in $CCACHE_DIR"
else
  echo "mutants: ccache not found, every copy is compiled in full"
fi

# Print the expected seconds of a row, from the seconds of its test
row_seconds() {
  local test
  if [[ "$(row_field "$1" status)" == equivalent* ]]; then
    echo 60
    return
  fi
  test="$(row_field "$1" test)"
  awk -v name="$test" '!/^#/ && $1 == name { print $2; found = 1; exit }
    END { if (!found) print 60 }' dv/test_seconds.txt 2>/dev/null || echo 60
}

# Run the baselines first, then the mutants, longest first and several at a time
stage=$SECONDS
for test in "${tests[@]}"; do echo "--baseline $test"; done | xargs -r -P "$jobs" -L 1 bash "$0"
echo "mutants: baselines took $((SECONDS - stage)) s"
stage=$SECONDS
for id in "${selected[@]}"; do echo "$(row_seconds "$id") $id"; done | sort -k1,1nr -k2,2 |
  awk '{print "--mutant " $2}' | xargs -r -P "$jobs" -L 1 bash "$0"
echo "mutants: mutants took $((SECONDS - stage)) s, $jobs at a time"
if command -v ccache >/dev/null; then
  ccache --show-stats 2>/dev/null | grep -i -E "^ *(hits|misses)" | head -n 2 | sed "s/^ */mutants: ccache /"
fi

# Summarize
passed=0
failed=0
listed=0
echo
printf "%-5s %-18s %-34s %s\n" "id" "test" "line" "result"
for id in "${selected[@]}"; do
  test="$(row_field "$id" test)"
  result="$(cat "$out/$id/result" 2>/dev/null || echo "no-result")"
  baseline="$(cat "$out/baseline/$test/result" 2>/dev/null || echo "no-result")"
  if [ "$baseline" != "passed" ] && [[ "$(row_field "$id" status)" != equivalent* ]]; then
    result="baseline-$baseline"
  fi
  where="$(row_field "$id" file | sed 's|.*/||'):$(row_field "$id" line)"
  reason=""
  if [ "$result" = "killed" ]; then
    reason="$(cat "$out/$id/reason" 2>/dev/null)"
  fi
  printf "%-5s %-18s %-34s %s %s\n" "$id" "$test" "$where" "$result" "$reason"
  if [ "$result" = "killed" ] || [ "$result" = "equivalent" ]; then
    passed=$((passed + 1))
  elif [ "$result" = "survived" ] && [[ "$(row_field "$id" status)" == survives* ]]; then
    listed=$((listed + 1))
    printf "%-5s %-18s %-34s %s\n" "" "" "" "listed: $(row_field "$id" status | sed 's/^survives: *//')"
  else
    failed=$((failed + 1))
  fi
done
for id in "${waived[@]}"; do
  printf "%-5s %-18s %-34s %s\n" "$id" "$(row_field "$id" test)" "" "waived: $(row_field "$id" status | sed 's/^waived: *//')"
done
echo
echo "mutants: ${#waived[@]} waived, ${#later[@]} not yet in CI (${later[*]:-none})"
echo "mutants: $SECONDS s in all"
echo "$passed passed, $failed failed, $listed survived as listed in the known issues"
[ "$failed" -eq 0 ]
