#!/usr/bin/env bash
# Merge the coverage of the last make test and report it
#
# Usage: dv/scripts/coverage_run.sh <every test name>. Each test of the last
# make test wrote build/test/<name>/coverage.dat. A passing test without one
# fails the run, and a failing test's coverage is left out.
set -u -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"
out="build/coverage"
list="build/test/suite_tests.txt"
mkdir -p "$out"

if ! command -v verilator_coverage >/dev/null; then
  echo "coverage: verilator_coverage not found"
  echo "coverage: FAILED"
  exit 1
fi
if [ ! -s "$list" ]; then
  echo "coverage: no suite run found ($list), run make coverage"
  echo "coverage: FAILED"
  exit 1
fi

# Collect the coverage file of every passing test of the last run
files=()
missing=0
left_out=0
while read -r t; do
  [ -n "$t" ] || continue
  status="$(cat "build/test/$t.status" 2>/dev/null || echo 1)"
  if [ "$status" != "0" ]; then
    echo "coverage: $t failed in make test, its coverage is left out"
    left_out=$((left_out + 1))
  elif [ -s "build/test/$t/coverage.dat" ]; then
    files+=("build/test/$t/coverage.dat")
  else
    echo "coverage: $t passed but wrote no build/test/$t/coverage.dat"
    missing=$((missing + 1))
  fi
done <"$list"
ran="$(grep -c . "$list")"
echo "coverage: ${#files[@]} coverage files from the $ran tests of the last make test, $left_out left out"
if [ "$ran" -lt "$#" ]; then
  echo "coverage: the last make test ran $ran of the $# tests, so the figures are of that subset"
fi
if [ "$missing" -ne 0 ] || [ "${#files[@]}" -eq 0 ]; then
  echo "coverage: FAILED"
  exit 1
fi

# Merge with Verilator's own tool, then annotate the sources
echo "coverage: merging with verilator_coverage"
rm -rf "$out/merged.dat" "$out/annotated"
if ! verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1; then
  cat "$out/merge.log"
  echo "coverage: FAILED (verilator_coverage could not merge)"
  exit 1
fi
verilator_coverage --annotate "$out/annotated" "$out/merged.dat" >"$out/annotate.log" 2>&1 || {
  cat "$out/annotate.log"
  echo "coverage: FAILED (verilator_coverage could not annotate)"
  exit 1
}

python3 dv/scripts/coverage_report.py "$out/merged.dat" \
  --exclusions dv/coverage/exclusions.txt \
  --cover-points dv/coverage/cover_points.txt \
  --known-misses dv/coverage/known_misses.txt \
  --report "$out/report.txt"
