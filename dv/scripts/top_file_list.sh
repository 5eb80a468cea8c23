#!/usr/bin/env bash
# Write the file list of the combined top-level build and print its path
#
# The list is every line of the tb.f files of the top-level tests (those that
# name the harness), each line once in first-seen order, then the combined top.
# BUL_TB_COMBINED makes the harnesses share the one device of bul_tb_top.
set -eu -o pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
cd "$root"
out="build/test/_obj/top_tests.f"
mkdir -p "$(dirname "$out")"

mapfile -t lists < <(grep -l "bul_tb_harness.sv" dv/tests/*/tb.f | sort)
if [ "${#lists[@]}" -eq 0 ]; then
  echo "top_file_list: no top-level tests found" >&2
  exit 1
fi

# Keep each line once, then add the combined top
tmp="$(mktemp "$out.XXXXXX")"
echo "+define+BUL_TB_COMBINED" >"$tmp"
cat "${lists[@]}" | sed -e 's/[[:space:]]*$//' -e '/^[[:space:]]*$/d' -e '/^[[:space:]]*\/\//d' |
  awk '!seen[$0]++' >>"$tmp"
printf "%s\n" dv/tests/common/bul_tb_top.vlt dv/tests/common/bul_tb_top.sv >>"$tmp"
if [ -f "$out" ] && cmp -s "$tmp" "$out"; then
  rm -f "$tmp"
else
  mv -f "$tmp" "$out"
fi
echo "$out"
