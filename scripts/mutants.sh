#!/usr/bin/env bash
# =============================================================================
# mutants.sh : draw and run one-line RTL faults
# =============================================================================

set -euo pipefail

mode=${1:-}
table=${2:-dv/mutants/mutants.tsv}
count=${3:-30}
seed=dv/mutants/seed
work=${MUTANT_DIR:-build/mutants}
# Wall-clock limit of one row, build and test together, in seconds. A row
# that hits it is undecided, never killed, so the limit leaves room for a
# cold build on a loaded machine.
timeout_s=${MUTANT_TIMEOUT:-900}
# A top-level row builds the whole engine, so it gets a longer limit and two
# compile jobs of its own.
top_timeout_s=${MUTANT_TOP_TIMEOUT:-3600}
top_build_jobs=${MUTANT_TOP_BUILD_JOBS:-2}

# Rows of these units only, named sf_iq or iq, or these rows only. A draw
# takes its lines from the files of these units only.
units=${MUTANT_UNITS:-}
ids=${MUTANT_IDS:-}
# Build suffix of the test targets (-main runs the main build only), and
# parallel rows
suffix=${MUTANT_SUFFIX:-}
jobs=${MUTANT_JOBS:-1}
# Draw only from the lines changed since this revision, or from the whole
# files changed since it with MUTANT_SINCE_SCOPE=files
since=${MUTANT_SINCE:-}
since_scope=${MUTANT_SINCE_SCOPE:-lines}

die() {
  echo "mutants: $*" >&2
  exit 1
}

[ -f rtl/sf_main.f ] || die "run from the repository root"

# -----------------------------------------------------------------------------
# Candidate lines and faults
# -----------------------------------------------------------------------------
# Prints one line per mutable RTL line: class, file, line number and the
# faults that apply, in the order of the fixed operator list. A line whose
# code appears twice in its file is left out, because a row is found again
# by its text.
list_candidates() {
  python3 - "$@" <<'PY'
import sys
from collections import Counter
sys.path.insert(0, 'scripts')
from mutants_ops import OPERATORS, classify, mutate, normal
for path in sys.argv[1:]:
    lines = open(path).read().split('\n')
    seen = Counter(normal(text) for text in lines)
    for number, text in enumerate(lines, 1):
        if seen[normal(text)] > 1:
            continue
        kind = classify(text)
        if kind:
            ops = [name for name, _ in OPERATORS if mutate(name, text) is not None]
            if ops:
                print(f"{kind}\t{path}\t{number}\t{','.join(ops)}")
PY
}

# Prints file and line number of every line that is new or changed in the
# working tree since a revision, or of every line of a changed file
changed_lines() {
  local rev=$1 scope=$2
  shift 2
  git rev-parse --verify -q "$rev^{commit}" > /dev/null || die "unknown revision $rev"
  case "$scope" in
    lines)
      git diff -U0 --no-color "$rev" -- "$@" | awk '
        /^\+\+\+ / {path = substr($2, 3); next}
        /^@@ / {
          split($3, span, ",")
          first = substr(span[1], 2) + 0
          n = (length(span) > 1) ? span[2] + 0 : 1
          for (i = 0; i < n; i++) print path "\t" first + i
        }' ;;
    files)
      local path
      git diff --name-only "$rev" -- "$@" | while read -r path; do
        awk -v path="$path" '{print path "\t" NR}' "$path"
      done ;;
    *) die "MUTANT_SINCE_SCOPE is lines or files, not $scope" ;;
  esac
}

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
draw() {
  [ -f "$seed" ] || die "missing seed file $seed"
  local scratch
  scratch=$(mktemp -d)
  trap 'rm -rf "$scratch"' RETURN

  # Every unit must be written before its lines can be drawn, and
  # MUTANT_UNITS keeps the files of those units only
  local files=() module name wanted
  for file in rtl/units/*.sv; do
    head -n1 "$file" | grep -q '^// stub' && die "$file is still a stub"
    if [ -n "$units" ]; then
      module=$(basename "$file" .sv)
      wanted=0
      for name in $units; do
        name=sf_${name#sf_}
        [[ "$module" == "$name" || "$module" == "$name"_* ]] && wanted=1
      done
      [ "$wanted" -eq 1 ] || continue
    fi
    files+=("$file")
  done
  [ ${#files[@]} -gt 0 ] || die "no unit files for MUTANT_UNITS=$units"
  list_candidates "${files[@]}" > "$scratch/all"
  if [ -n "$since" ]; then
    changed_lines "$since" "$since_scope" "${files[@]}" > "$scratch/changed"
    awk -F'\t' 'FILENAME == ARGV[1] {keep[$1 "\t" $2] = 1; next} (($2 "\t" $3) in keep)' \
      "$scratch/changed" "$scratch/all" > "$scratch/since"
    mv "$scratch/since" "$scratch/all"
  fi

  # Lines already in the table are not drawn again
  local next=1
  if [ -f "$table" ]; then
    awk -F'\t' '!/^#/ && $1 != "id" {print $2 "\t" $3}' "$table" > "$scratch/taken"
    # Rows that left the table keep their ids, so new ids follow the highest
    next=$(awk -F'\t' '!/^#/ && $1 != "id" {id = substr($1, 2) + 0; if (id > n) n = id} END {print n + 1}' "$table")
  else
    : > "$scratch/taken"
  fi
  awk -F'\t' 'FILENAME == ARGV[1] {taken[$1 "\t" $2] = 1; next} !(($2 "\t" $3) in taken)' \
    "$scratch/taken" "$scratch/all" > "$scratch/free"

  local half=$((count / 2))
  grep -P '^control\t' "$scratch/free" | shuf --random-source="$seed" -n "$half" > "$scratch/pick" || true
  grep -P '^data\t' "$scratch/free" | shuf --random-source="$seed" -n "$((count - half))" >> "$scratch/pick" || true
  # A few changed lines may not split evenly, so the rest comes from either class
  if [ -n "$since" ] && [ "$(wc -l < "$scratch/pick")" -lt "$count" ]; then
    awk -F'\t' 'FILENAME == ARGV[1] {picked[$2 "\t" $3] = 1; next} !(($2 "\t" $3) in picked)' \
      "$scratch/pick" "$scratch/free" | shuf --random-source="$seed" \
      -n "$((count - $(wc -l < "$scratch/pick")))" >> "$scratch/pick" || true
  fi
  [ "$(wc -l < "$scratch/pick")" -eq "$count" ] || die "fewer than $count candidate lines"

  local targets
  targets=$(make -pq 2>/dev/null | grep -oP '^test-[A-Za-z0-9_-]+(?=:)' | sort -u | tr '\n' ' ' || true)
  if [ ! -f "$table" ]; then
    mkdir -p "$(dirname "$table")"
    {
      echo "# Deliberate test bugs, never design options: each row is one RTL fault that"
      echo "# a test must catch. scripts/mutants.sh applies a row to a copy of the"
      echo "# repository only, so the RTL itself never carries a fault."
      echo "# A row is found by its original text, tried first at its line. A row whose"
      echo "# text is missing or on several lines is not applied and fails the run."
      echo "# A survivor carries \"equivalent: reason\" or \"gap: reason\" as its waiver."
      printf 'id\tfile\tline\told\tnew\tunit\ttest\twaiver\n'
    } > "$table"
  fi
  python3 - "$scratch/pick" "$next" "$targets" >> "$table" <<'PY'
import sys
sys.path.insert(0, 'scripts')
from mutants_ops import mutate
pick, first, targets = sys.argv[1], int(sys.argv[2]), sys.argv[3].split()
units = ['sf_thread_sel', 'sf_rat', 'sf_freelist', 'sf_ckpt', 'sf_dispatch',
         'sf_rob', 'sf_iq', 'sf_busy', 'sf_replay', 'sf_cfg']
for offset, row in enumerate(open(pick).read().splitlines()):
    kind, path, number, ops = row.split('\t')
    ident = first + offset
    ops = ops.split(',')
    op = ops[(ident - 1) % len(ops)]
    text = open(path).read().split('\n')[int(number) - 1]
    new = mutate(op, text)
    module = path.split('/')[-1][:-3]
    unit = max((u for u in units if module == u or module.startswith(u + '_')),
               key=len, default='top')
    test = 'test-top-main'
    own = {'sf_busy': 'sched', 'sf_replay': 'sched', 'sf_dispatch': 'thread_sel',
           'sf_partition': 'thread_sel'}.get(unit, unit[3:])
    if unit != 'top' and f"test-{own}" in targets:
        test = f"test-{own}"
    print(f"m{ident:02d}\t{path}\t{number}\t{text.strip()}\t{new.strip()}\t{unit}\t{test}\t")
PY
  echo "mutants: drew $count rows into $table"
}

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
copy_repo() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C . --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# A test column names a unit test target, or test-top:NAME[,NAME] for
# top-level tests, which run on the main build unless the suffix says edge.
# Build failures are told apart from test failures by the compiler's own
# messages. A top-level test that ran out of wall-clock time or never started,
# and a job the machine ran out of room for, are undecided, so none of them
# is ever counted as killed. A fault that only adds a lint warning still
# builds, because the copies keep warnings from being fatal.
run_test() {
  local dir=$1 test=$2 log=$3
  local status=0 target filter="" limit=$timeout_s build_jobs=1
  if [[ $test == test-top:* ]]; then
    local names=${test#test-top:}
    target=test-top${suffix:--main}
    filter="^(${names//,/|})\$"
    limit=$top_timeout_s
    build_jobs=$top_build_jobs
  else
    target=$test$suffix
  fi
  TOP_JOBS=1 TOP_FILTER=$filter timeout "$limit" \
    make -C "$dir" -j"$build_jobs" --no-print-directory "$target" BUILD_DIR=build VL_WARN=-Wno-fatal \
    > "$log" 2>&1 \
    || status=$?
  if [ "$status" -eq 124 ]; then
    echo "timeout after $limit s"
  elif [ "$status" -eq 0 ]; then
    echo passed
  elif grep -qE 'Exiting due to|: error:|No rule to make target' "$log"; then
    echo build-error
  elif grep -qE 'No space left on device|Cannot allocate memory|memory exhausted|[0-9] Killed|\] Killed|^Killed' "$log"; then
    echo "undecided: $(grep -m1 -E 'No space left|Cannot allocate|memory exhausted|[0-9] Killed|\] Killed|^Killed' "$log")"
  elif grep -qE 'time-out after|no simulator|no commit trace|no verdict in the log' "$log"; then
    echo "undecided: $(grep -m1 -E 'time-out after|no simulator|no commit trace|no verdict' "$log")"
  else
    echo failed
  fi
}

run() {
  [ -f "$table" ] || die "no table $table"
  mkdir -p "$work"
  rm -f "$work"/*.result "$work"/*.seconds

  # Selection
  local rows=()
  while IFS=$'\t' read -r id file line old new unit test waiver; do
    [[ "$id" == \#* || "$id" == id || -z "$id" ]] && continue
    if [ -n "$units" ]; then
      local wanted=0
      for name in $units; do
        [[ "$unit" == "$name" || "$unit" == "sf_$name" ]] && wanted=1
      done
      [ "$wanted" -eq 1 ] || continue
    fi
    [ -z "$ids" ] || [[ " $ids " == *" $id "* ]] || continue
    rows+=("$id")
  done < "$table"
  [ ${#rows[@]} -gt 0 ] || die "no rows selected"

  # Rows that cannot be applied are reported here and never built
  local build=main
  [[ $suffix == -edge ]] && build=edge
  declare -A place
  python3 scripts/mutants_ops.py check "$table" "$build" dv/tb/known_failures.list "${rows[*]}" \
    > "$work/check.tsv" || die "table check did not run"
  local applied=()
  while IFS=$'\t' read -r id status detail; do
    if [ "$status" = ok ]; then
      place[$id]=$detail
      applied+=("$id")
    else
      echo "NOT APPLIED: $detail" > "$work/$id.result"
      echo "mutants: $id NOT APPLIED: $detail" >&2
    fi
  done < "$work/check.tsv"
  for id in "${rows[@]}"; do
    [ -n "${place[$id]+set}" ] || [ -f "$work/$id.result" ] \
      || echo "NOT APPLIED: no answer from the table check" > "$work/$id.result"
  done

  # Each test must pass on the unchanged design before its mutants count.
  # Baselines go first in the queue and a row waits only for its own. The
  # top-level and thread select tests take longest, so they go first.
  local tests=()
  slow_rank() {
    case $1 in
      test-top:*)      echo 0 ;;
      *thread_sel*)    echo 1 ;;
      *)               echo 2 ;;
    esac
  }
  local test
  while read -r test; do
    tests+=("$test")
  done < <(awk -F'\t' -v list=" ${applied[*]} " \
    '!/^#/ && $1 != "id" && index(list, " " $1 " ") {print $7}' "$table" | sort -u \
    | while read -r test; do echo "$(slow_rank "$test") $test"; done | sort | cut -d' ' -f2)
  local running=0
  rm -rf "$work/base"
  [ ${#tests[@]} -eq 0 ] || copy_repo "$work/base"

  baseline_key() {
    local key=${1//[:,]/_}
    echo "$work/base-$key"
  }

  run_baseline() {
    local test=$1 key
    key=$(baseline_key "$test")
    { run_test "$work/base" "$test" "$key.log" || echo "no result"; } > "$key.partial"
    mv "$key.partial" "$key.result"
  }

  # Rows run in parallel, each in its own copy
  run_row() {
    local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
    local dir="$work/$id" log="$work/$id.log" result key base start
    key=$(baseline_key "$test")
    while [ ! -f "$key.result" ]; do sleep 5; done
    start=$SECONDS
    base=$(cat "$key.result")
    if [ "$base" != passed ]; then
      result="not-run (baseline $test $base)"
    else
      copy_repo "$dir"
      # Top-level rows reuse the baseline's programs and traces
      if [[ $test == test-top:* ]] && [ -d "$work/base/build/programs" ]; then
        mkdir -p "$dir/build"
        cp -a "$work/base/build/programs" "$dir/build/programs"
      fi
      local reason
      if ! reason=$(python3 scripts/mutants_ops.py apply "$dir/$file" "$line" "$old" "$new" 2>&1); then
        result="NOT APPLIED: $reason"
      else
        result=$(run_test "$dir" "$test" "$log")
        case $result in
          failed) result=killed ;;
          passed) result=survived ;;
        esac
      fi
      [ -n "${MUTANT_KEEP:-}" ] || rm -rf "$dir"
    fi
    echo "$result" > "$work/$id.result"
    echo $((SECONDS - start)) > "$work/$id.seconds"
  }

  queue() {
    "$@" &
    running=$((running + 1))
    if [ "$running" -ge "$jobs" ]; then
      wait -n || true
      running=$((running - 1))
    fi
  }

  for test in "${tests[@]}"; do
    queue run_baseline "$test"
  done
  local pass
  for pass in 0 1 2; do
    while IFS=$'\t' read -r id file line old new unit test waiver; do
      [ -n "${place[$id]+set}" ] || continue
      [ "$(slow_rank "$test")" -eq "$pass" ] || continue
      queue run_row "$id" "$file" "${place[$id]}" "$old" "$new" "$test"
    done < "$table"
  done
  wait || true
  for test in "${tests[@]}"; do
    echo "baseline $test$suffix: $(cat "$(baseline_key "$test").result")"
  done
  rm -rf "$work/base"

  # Results
  local killed=0 survived=0 waived=0 gaps=0 other=0 commit
  commit=$(git rev-parse --short HEAD 2>/dev/null || echo "no git")
  [ -z "$(git status --porcelain -- rtl dv 2>/dev/null)" ] || commit="$commit with local changes"
  local shown
  {
    echo "# Written by scripts/mutants.sh run ($table, ${#rows[@]} rows, build $build, commit $commit)"
    while IFS=$'\t' read -r id file line old new unit test waiver; do
      [[ " ${rows[*]} " == *" $id "* ]] || continue
      local result where=$line
      result=$(cat "$work/$id.result" 2>/dev/null || echo "no result")
      [ -n "${place[$id]+set}" ] && where=${place[$id]}
      if [ "$result" = survived ] && [[ $waiver == equivalent:* ]]; then
        result="survived, waived as ${waiver}"
        waived=$((waived + 1))
      elif [ "$result" = survived ] && [[ $waiver == gap:* ]]; then
        result="survived, listed test ${waiver}"
        gaps=$((gaps + 1))
      elif [ "$result" = killed ]; then
        killed=$((killed + 1))
        [ -n "$waiver" ] && result="killed, the waiver column no longer holds"
      elif [ "$result" = survived ]; then
        survived=$((survived + 1))
      else
        other=$((other + 1))
      fi
      [ "$where" != "$line" ] && result="$result (line $where, table says $line)"
      shown=$test$suffix
      [[ $test == test-top:* ]] && shown=$test
      printf '%-5s %-14s %-30s %5s s  %s\n' "$id" "$unit" "$shown" \
        "$(cat "$work/$id.seconds" 2>/dev/null || echo -)" "$result"
    done < "$table"
    echo "summary: ${#rows[@]} rows, $killed killed, $survived survived, $waived waived," \
         "$gaps listed test gaps, $other not decided"
  } > "$work/results.txt"
  cat "$work/results.txt"
  [ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
}

# -----------------------------------------------------------------------------
# Check and relocate
# -----------------------------------------------------------------------------
# Finds every row's line without building anything, and fails on a row that
# would not apply.
check() {
  [ -f "$table" ] || die "no table $table"
  local report bad
  report=$(python3 scripts/mutants_ops.py check "$table" main dv/tb/known_failures.list "") \
    || die "table check did not run"
  bad=$(awk -F'\t' '$2 != "ok"' <<< "$report")
  awk -F'\t' '$2 == "ok" {n++} END {printf "mutants: %d rows apply\n", n}' <<< "$report"
  [ -z "$bad" ] || { echo "$bad" | sed 's/\terror\t/: NOT APPLIED: /' >&2; exit 1; }
}

# Rewrites the line column of rows found at another line. The original and
# faulty text are never touched.
relocate() {
  [ -f "$table" ] || die "no table $table"
  python3 scripts/mutants_ops.py relocate "$table"
}

case $mode in
  draw)     draw ;;
  run)      run ;;
  check)    check ;;
  relocate) relocate ;;
  *)        die "usage: $0 draw|run|check|relocate [table] [count]" ;;
esac
