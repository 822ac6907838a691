#!/usr/bin/env bash
# =============================================================================
# sf_run_top.sh : run every top-level test of one build
# =============================================================================
set -u

build=$1
sim=$2
programs=$3
logs=$4
known_list=$5
shift 5
lists=("$@")
jobs=${TOP_JOBS:-$(nproc)}
filter=${TOP_FILTER:-}
select_list=${TOP_SELECT:-}
read -r -a extra <<< "${TOP_ARGS:-}"

# The longest test takes about 300 s with coverage on an idle 8-core machine,
# and ran past 600 s beside a synthesis run. One hour leaves room for a
# two-core machine loaded several times over, while a hang is still caught
# by the testbench's cycle watchdog long before.
time_limit=${TOP_TIME_LIMIT:-3600}

[[ $jobs -lt 1 ]] && jobs=1
mkdir -p "$logs"
rm -f "$logs/summary"

# -----------------------------------------------------------------------------
# One test, verdict in its own file
# -----------------------------------------------------------------------------
run_one() {
  local name=$1 program=$2
  shift 2
  local log="$logs/$name.log"
  local args=() missing="" arg status start

  for arg in "$@"; do
    if [[ $arg =~ ^\+prog([0-9])=(.+)$ ]]; then
      args+=("+prog${BASH_REMATCH[1]}=$programs/${BASH_REMATCH[2]}.trace")
      [[ -s "$programs/${BASH_REMATCH[2]}.trace" ]] || missing="$programs/${BASH_REMATCH[2]}.trace"
    else
      args+=("$arg")
    fi
  done
  [[ -s "$programs/$program.trace" ]] || missing="$programs/$program.trace"

  start=$SECONDS
  if [[ ! -x "$sim" ]]; then
    echo "no simulator $sim" > "$log"
  elif [[ -n "$missing" ]]; then
    echo "no commit trace $missing" > "$log"
  else
    timeout "$time_limit" "$sim" +test="$name" +prog="$programs/$program.trace" "${args[@]}" \
      "${extra[@]}" < /dev/null > "$log" 2>&1
    status=$?
    [[ $status -eq 124 ]] && echo "time-out after $time_limit s" >> "$log"
  fi

  echo $((SECONDS - start)) > "$logs/$name.seconds"
  if grep -q "^PASS $name\$" "$log"; then
    echo "pass" > "$logs/$name.verdict"
  else
    grep -m1 -E "ERROR|FAIL|%Error|%Fatal|no simulator|no commit trace|time-out" "$log" \
      > "$logs/$name.verdict" || echo "no verdict in the log" > "$logs/$name.verdict"
  fi
}

# -----------------------------------------------------------------------------
# Read the lists
# -----------------------------------------------------------------------------
# A line holds a name, a program, an optional build column (main, edge or
# all) and plusargs. TOP_FILTER keeps the names that match it, and TOP_ARGS
# adds plusargs to every test.
names=()
declare -A seen
declare -A lines
for list in "${lists[@]}"; do
  if [[ ! -f "$list" ]]; then
    echo "FAIL  $build: no test list $list"
    exit 1
  fi
  while read -r name program rest; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    read -r -a words <<< "$rest"
    only=all
    if [[ ${#words[@]} -gt 0 && ${words[0]} != +* ]]; then
      only=${words[0]}
      words=("${words[@]:1}")
      if [[ $only != main && $only != edge && $only != all ]]; then
        echo "FAIL  $build: test $name in $list has build column '$only'"
        exit 1
      fi
    fi
    [[ $only != all && $only != "$build" ]] && continue
    [[ -n "$filter" && ! $name =~ $filter ]] && continue
    if [[ -n "${seen[$name]+set}" ]]; then
      echo "FAIL  $build: test $name listed twice (${seen[$name]} and $list)"
      exit 1
    fi
    seen[$name]=$list
    names+=("$name")
    lines[$name]="$program ${words[*]}"
  done < "$list"
done

# -----------------------------------------------------------------------------
# Named selection
# -----------------------------------------------------------------------------
# TOP_SELECT names a list of tests to run, each with a build column, in the
# order given. A selected name missing from the test lists fails the run.
if [[ -n "$select_list" ]]; then
  if [[ ! -f "$select_list" ]]; then
    echo "FAIL  $build: no selection list $select_list"
    exit 1
  fi
  selected=()
  declare -A picked
  while read -r name only rest; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    if [[ $only != main && $only != edge && $only != all ]]; then
      echo "FAIL  $build: test $name in $select_list has build column '$only'"
      exit 1
    fi
    [[ $only != all && $only != "$build" ]] && continue
    if [[ -z "${lines[$name]+set}" ]]; then
      [[ -n "$filter" && ! $name =~ $filter ]] && continue
      echo "FAIL  $build: test $name of $select_list is not in the test lists of this build"
      exit 1
    fi
    if [[ -n "${picked[$name]+set}" ]]; then
      echo "FAIL  $build: test $name selected twice in $select_list"
      exit 1
    fi
    picked[$name]=1
    selected+=("$name")
  done < "$select_list"
  names=("${selected[@]}")
fi

# -----------------------------------------------------------------------------
# Run them, as many at a time as there are processors
# -----------------------------------------------------------------------------
for name in "${names[@]}"; do
  rm -f "$logs/$name.verdict"
  # shellcheck disable=SC2086
  run_one "$name" ${lines[$name]} < /dev/null &
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
done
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
  seconds=$(cat "$logs/$name.seconds" 2>/dev/null || echo "?")
  if [[ "$verdict" == "pass" ]]; then
    if [[ -n "${known[$name]+set}" ]]; then
      fixed=$((fixed + 1))
      echo "FIXED $build $name: listed as a known failure but passed, remove it from the list"
    else
      passed=$((passed + 1))
      echo "PASS  $build $name (${seconds} s)"
    fi
  elif [[ -n "${known[$name]+set}" ]]; then
    expected=$((expected + 1))
    echo "KNOWN $build $name (${seconds} s): $verdict"
  else
    failed=$((failed + 1))
    echo "FAIL  $build $name (${seconds} s): $verdict"
  fi
  grep -h "^MEASURE " "$logs/$name.log" 2>/dev/null
done

summary="top-level $build: ${#names[@]} tests, $passed passed, $expected known failures,"
summary+=" $fixed fixed, $failed failed"
echo "$summary" > "$logs/summary"
echo "$summary, logs in $logs"
if [[ $fixed -gt 0 ]]; then
  echo "top-level $build: *** $fixed known failures now pass, update the known failures list ***"
fi
[[ ${#names[@]} -gt 0 && $failed -eq 0 ]]
