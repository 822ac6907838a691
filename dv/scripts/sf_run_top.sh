#!/usr/bin/env bash
# =============================================================================
# sf_run_top.sh : run every top-level test of one build
# =============================================================================
set -u

build=$1
sim=$2
list=$3
programs=$4
logs=$5
known_list=${6:-}
jobs=${TOP_JOBS:-$(nproc)}
time_limit=${TOP_TIME_LIMIT:-300}

[[ $jobs -gt 2 ]] && jobs=2
[[ $jobs -lt 1 ]] && jobs=1
mkdir -p "$logs"

# -----------------------------------------------------------------------------
# One test, verdict in its own file
# -----------------------------------------------------------------------------
run_one() {
  local name=$1 program=$2 args=$3
  local log="$logs/$name.log"
  local trace="$programs/$program.trace"
  local status

  if [[ ! -x "$sim" ]]; then
    echo "no simulator $sim" > "$log"
  elif [[ ! -s "$trace" ]]; then
    echo "no commit trace $trace" > "$log"
  else
    # shellcheck disable=SC2086
    timeout "$time_limit" "$sim" +test="$name" +prog="$trace" $args < /dev/null > "$log" 2>&1
    status=$?
    [[ $status -eq 124 ]] && echo "time-out after $time_limit s" >> "$log"
  fi

  if grep -q "^PASS $name\$" "$log"; then
    echo "pass" > "$logs/$name.verdict"
  else
    grep -m1 -E "ERROR|FAIL|%Error|%Fatal|no simulator|no commit trace|time-out" "$log" \
      > "$logs/$name.verdict" || echo "no verdict in the log" > "$logs/$name.verdict"
  fi
}

# -----------------------------------------------------------------------------
# Run the list, at most two tests at a time
# -----------------------------------------------------------------------------
names=()
while read -r name program args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  names+=("$name")
  rm -f "$logs/$name.verdict"
  run_one "$name" "$program" "$args" < /dev/null &
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
done < "$list"
wait

# -----------------------------------------------------------------------------
# Verdicts against the known failures
# -----------------------------------------------------------------------------
declare -A known
if [[ -n "$known_list" && -f "$known_list" ]]; then
  while read -r name kbuild reason; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    [[ "$kbuild" == "$build" || "$kbuild" == "all" ]] && known[$name]=$reason
  done < "$known_list"
fi

passed=0
failed=0
expected=0
fixed=0
for name in "${names[@]}"; do
  verdict=$(cat "$logs/$name.verdict" 2>/dev/null || echo "no verdict")
  if [[ "$verdict" == "pass" ]]; then
    if [[ -n "${known[$name]+set}" ]]; then
      fixed=$((fixed + 1))
      echo "FIXED $build $name: listed as a known failure but passed, remove it from the list"
    else
      passed=$((passed + 1))
      echo "PASS  $build $name"
    fi
  elif [[ -n "${known[$name]+set}" ]]; then
    expected=$((expected + 1))
    echo "KNOWN $build $name: $verdict"
  else
    failed=$((failed + 1))
    echo "FAIL  $build $name: $verdict"
  fi
  grep -h "^MEASURE " "$logs/$name.log" 2>/dev/null
done

echo "top-level $build: ${#names[@]} tests, $passed passed, $expected known failures," \
     "$fixed fixed, $failed failed, logs in $logs"
if [[ $fixed -gt 0 ]]; then
  echo "top-level $build: *** $fixed known failures now pass, update the known failures list ***"
fi
[[ ${#names[@]} -gt 0 && $failed -eq 0 ]]
