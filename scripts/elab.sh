#!/usr/bin/env bash
# =============================================================================
# elab.sh : elaborate one build in Yosys and check its structure
# =============================================================================
set -euo pipefail

build=$1
out=$2
mkdir -p "$out"
log="$out/sf_$build.log"

# The Yosys front end ties an undriven variable to x, so undriven nets are
# found by the same front end's unassigned-variable check first.
slang -q -f "rtl/sf_$build.f" --top sf_engine -Wunassigned-variable -Werror

# Latches, loops and multiply driven nets fail the run.
TMPDIR=/tmp yosys -q -l "$log" -p "
  read_slang -f rtl/sf_$build.f --top sf_engine --unroll-limit 1000000
  hierarchy -check -top sf_engine
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  check -assert -noinit
  tee -o $out/sf_$build.stat stat
" >/dev/null

grep -q "Found and reported 0 problems" "$log" || {
  echo "elab: $build: structural check did not report a clean result" >&2
  exit 1
}
cells=$(grep -m1 -E '^ +[0-9]+ +cells$' "$out/sf_$build.stat" | awk '{print $1}')
[ -n "$cells" ] || { echo "elab: $build: no cell count in the statistics" >&2; exit 1; }
echo "elab: $build clean ($cells cells before synthesis)"
