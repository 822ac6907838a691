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

# Rows of these units only, named sf_iq or iq
units=${MUTANT_UNITS:-}
# Build suffix of the test targets (-main runs the main build only), and
# parallel rows
suffix=${MUTANT_SUFFIX:-}
jobs=${MUTANT_JOBS:-1}

die() {
  echo "mutants: $*" >&2
  exit 1
}

[ -f rtl/sf_main.f ] || die "run from the repository root"

# -----------------------------------------------------------------------------
# Candidate lines and faults
# -----------------------------------------------------------------------------
# Prints one line per mutable RTL line: class, file, line number and the
# faults that apply, in the order of the fixed operator list.
list_candidates() {
  python3 - "$@" <<'PY'
import sys
sys.path.insert(0, 'scripts')
from mutants_ops import OPERATORS, classify, mutate
for path in sys.argv[1:]:
    for number, text in enumerate(open(path).read().split('\n'), 1):
        kind = classify(text)
        if kind:
            ops = [name for name, _ in OPERATORS if mutate(name, text) is not None]
            if ops:
                print(f"{kind}\t{path}\t{number}\t{','.join(ops)}")
PY
}

# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
draw() {
  [ -f "$seed" ] || die "missing seed file $seed"
  local scratch
  scratch=$(mktemp -d)
  trap 'rm -rf "$scratch"' RETURN

  # Every unit must be written before its lines can be drawn
  local files=()
  for file in rtl/units/*.sv; do
    head -n1 "$file" | grep -q '^// stub' && die "$file is still a stub"
    files+=("$file")
  done
  list_candidates "${files[@]}" > "$scratch/all"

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
  [ "$(wc -l < "$scratch/pick")" -eq "$count" ] || die "fewer than $count candidate lines"

  local targets
  targets=$(make -pq 2>/dev/null | grep -oP '^test-[A-Za-z0-9_-]+(?=:)' | sort -u | tr '\n' ' ' || true)
  if [ ! -f "$table" ]; then
    mkdir -p "$(dirname "$table")"
    {
      echo "# Deliberate test bugs: each row is one RTL fault that a test must catch."
      echo "# scripts/mutants.sh run applies a row to a copy of the repository only."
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

# Build failures are told apart from test failures by the compiler's own
# messages, so that a fault that does not compile is never counted as killed.
run_test() {
  local dir=$1 test=$2 log=$3
  local status=0
  timeout "$timeout_s" make -C "$dir" --no-print-directory "$test" BUILD_DIR=build > "$log" 2>&1 || status=$?
  if [ "$status" -eq 124 ]; then
    echo timeout
  elif [ "$status" -eq 0 ]; then
    echo passed
  elif grep -qE 'Exiting due to|: error:|No rule to make target' "$log"; then
    echo build-error
  else
    echo failed
  fi
}

run() {
  [ -f "$table" ] || die "no table $table"
  mkdir -p "$work"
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
    rows+=("$id")
  done < "$table"
  [ ${#rows[@]} -gt 0 ] || die "no rows selected"

  # Each test must pass on the unchanged design before its mutants count
  declare -A baseline
  local tests
  tests=$(awk -F'\t' -v list=" ${rows[*]} " '!/^#/ && $1 != "id" && index(list, " " $1 " ") {print $7}' "$table" | sort -u)
  copy_repo "$work/base"
  local running=0
  for test in $tests; do
    run_test "$work/base" "$test$suffix" "$work/base-$test.log" > "$work/base-$test.result" &
    running=$((running + 1))
    if [ "$running" -ge "$jobs" ]; then
      wait -n || true
      running=$((running - 1))
    fi
  done
  wait
  for test in $tests; do
    baseline[$test$suffix]=$(cat "$work/base-$test.result")
    echo "baseline $test$suffix: ${baseline[$test$suffix]}"
  done
  rm -rf "$work/base"

  # Rows run in parallel, each in its own copy
  run_row() {
    local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
    local dir="$work/$id" log="$work/$id.log" result
    if [ "${baseline[$test]}" != passed ]; then
      result="not-run (baseline $test ${baseline[$test]})"
    else
      copy_repo "$dir"
      if ! python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split('\n')
except OSError:
    sys.exit(1)
# A line that moved since the draw is found again by its text, if unique
if number > len(lines) or lines[number - 1].strip() != old:
    found = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    if len(found) != 1:
        sys.exit(1)
    number = found[0]
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
open(path, 'w').write('\n'.join(lines))
PY
      then
        result=gone
      else
        case $(run_test "$dir" "$test" "$log") in
          failed)      result=killed ;;
          passed)      result=survived ;;
          timeout)     result="timeout after ${timeout_s} s" ;;
          build-error) result=build-error ;;
        esac
      fi
      [ -n "${MUTANT_KEEP:-}" ] || rm -rf "$dir"
    fi
    echo "$result" > "$work/$id.result"
  }

  running=0
  while IFS=$'\t' read -r id file line old new unit test waiver; do
    [[ " ${rows[*]} " == *" $id "* ]] || continue
    run_row "$id" "$file" "$line" "$old" "$new" "$test$suffix" &
    running=$((running + 1))
    if [ "$running" -ge "$jobs" ]; then
      wait -n || true
      running=$((running - 1))
    fi
  done < "$table"
  wait || true

  local killed=0 survived=0 waived=0 other=0
  while IFS=$'\t' read -r id file line old new unit test waiver; do
    [[ " ${rows[*]} " == *" $id "* ]] || continue
    local result
    result=$(cat "$work/$id.result" 2>/dev/null || echo "no result")
    if [ "$result" = survived ] && [ -n "$waiver" ]; then
      result="survived, waived: $waiver"
      waived=$((waived + 1))
    elif [ "$result" = killed ]; then
      killed=$((killed + 1))
    elif [ "$result" = survived ]; then
      survived=$((survived + 1))
    else
      other=$((other + 1))
    fi
    printf '%-5s %-14s %-20s %s\n' "$id" "$unit" "$test$suffix" "$result"
  done < "$table"

  echo "summary: ${#rows[@]} rows, $killed killed, $survived survived, $waived waived, $other not decided"
  [ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
}

case $mode in
  draw) draw ;;
  run)  run ;;
  *)    die "usage: $0 draw|run [table] [count]" ;;
esac
