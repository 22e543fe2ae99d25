#!/usr/bin/env bash
# Usage: tools/run_mutants.sh TABLE WORK_DIR [ID...]
set -u -o pipefail
table=$1
work=$2
shift 2
root=$(cd "$(dirname "$0")/.." && pwd)
jobs=${JOBS:-$(nproc)}
timeout_s=${MUTANT_TIMEOUT:-900}
mkdir -p "$work"
work=$(cd "$work" && pwd)
rm -rf "$work"/d[0-9]*-* "$work/clean" "$work/source"
export root work timeout_s

# SOURCE
# Rows run against the last commit, never against edits still in the work
# tree, so that a verdict can be repeated from the commit alone.
mkdir -p "$work/source"
git -C "$root" archive --format=tar HEAD | tar -x -C "$work/source" || {
  echo "FAIL mutants (no commit to copy from $root)"
  exit 1
}
waivers=$work/source/dv/mutants/waivers.tsv
equivalents=$work/source/dv/mutants/equivalent.tsv
waived_rows=$(awk -F '\t' '$1 != "id" && $1 != "" && $1 !~ /^#/' "$waivers" 2>/dev/null | wc -l)
if [ "$waived_rows" -gt 2 ]; then
  echo "FAIL mutants ($waived_rows rows in dv/mutants/waivers.tsv, at most two are allowed)"
  exit 1
fi

# ROWS
rows=$work/rows.tsv
: >"$rows"
while IFS=$'\t' read -r id file line class operator old new test; do
  case "$id" in '' | '#'* | id) continue ;; esac
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$class" "$operator" "$old" "$new" "$test" >>"$rows"
done <"$table"

copy_tree() {
  mkdir -p "$1"
  cp -a "$work/source/." "$1/"
}

# One run of one testbench in the simulator of record. The row's test names
# the testbench and the run line of its runs.txt.
run_test() {
  local tree=$1 test=$2 log=$3
  local bench=${test%%:*} run=${test#*:} name seed args
  if [ "$bench" = "$test" ] || [ ! -f "$tree/dv/tb/$bench/runs.txt" ]; then
    echo "no such test $test" >"$log"
    echo no-test
    return
  fi
  read -r name seed args < <(awk -v run="$run" '$1 == run' "$tree/dv/tb/$bench/runs.txt")
  if [ -z "${name:-}" ]; then
    echo "no run $run in dv/tb/$bench/runs.txt" >"$log"
    echo no-test
    return
  fi

  # A bench with a shared_build file runs in that bench's build, with the
  # plusargs that pick it there.
  local key=$bench extra=""
  [ ! -f "$tree/dv/tb/$bench/shared_build" ] || read -r key extra <"$tree/dv/tb/$bench/shared_build"

  if ! (cd "$tree" && poppy sim --lint-only -Irtl -f dv/tb/"$key"/files.f --top tb_"$key") >"$log" 2>&1 </dev/null; then
    echo no-build
    return
  fi

  # Mutants run side by side, so each simulation keeps to one thread.
  # shellcheck disable=SC2086
  (cd "$tree" && timeout "$timeout_s" poppy sim --threads 1 -Irtl -f dv/tb/"$key"/files.f \
    --top tb_"$key" --seed "$seed" $extra $args) >>"$log" 2>&1 </dev/null
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "TB PASS" "$log"; then
    echo passed
  elif [ $rc -eq 124 ]; then
    echo timeout
  elif [ $rc -eq 0 ] || { [ $rc -eq 1 ] && grep -Eq '^(FATAL|ERROR|Error|error)|\$error|\$fatal|[Aa]ssert' "$log"; }; then
    echo failed
  else
    echo "crash $rc"
  fi
}
export -f run_test

# Each mutant gets a fresh copy of the tree, so the design is never touched.
# A line that has moved is still found while its text is in the file once.
run_mutant() {
  local id=$1 file line old new test
  local tree=$work/$id/tree log=$work/$id/run.log at outcome
  IFS=$'\t' read -r file line old new test < <(awk -F '\t' -v id="$id" -v OFS='\t' '$1 == id { print $2, $3, $6, $7, $8 }' "$work/rows.tsv")
  mkdir -p "$work/$id"
  copy_tree "$tree"
  at=$(python3 - "$tree/$file" "$line" "$old" "$new" <<'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split("\n")
except OSError:
    sys.exit(0)
if not (number <= len(lines) and lines[number - 1] == old):
    found = [index + 1 for index, text in enumerate(lines) if text == old]
    if len(found) != 1:
        sys.exit(0)
    number = found[0]
lines[number - 1] = new
open(path, "w").write("\n".join(lines))
print(number)
EOF
  )
  if [ -z "$at" ]; then
    echo stale >"$work/$id/verdict"
    rm -rf "$tree"
    return
  fi
  outcome=$(run_test "$tree" "$test" "$log")
  case "$outcome" in
    passed) echo survived ;;
    failed) echo killed ;;
    no-build | no-test) echo "$outcome" ;;
    *) echo "no-verdict ($outcome)" ;;
  esac >"$work/$id/verdict"
  echo "$at" >"$work/$id/line"
  rm -rf "$tree"
}
export -f copy_tree run_mutant

# CLEAN RUNS
# Every test of the table must pass on the unmutated tree, or its kills mean
# nothing.
copy_tree "$work/clean/tree"
cut -f8 "$rows" | sort -u >"$work/clean/tests"
xargs -P "$jobs" -I{} bash -c 'run_test "$work/clean/tree" "$1" "$work/clean/$1.log" >"$work/clean/$1.outcome"' _ {} \
  <"$work/clean/tests"

# MUTANT RUNS
cut -f1 "$rows" | xargs -P "$jobs" -n 1 bash -c 'run_mutant "$1"' _

# PROOFS
# A survivor listed in equivalent.tsv passes only on a proof of this run. The
# proofs run JOBS at a time from the committed copy of the tree.
: >"$work/proofs"
while IFS=$'\t' read -r id _; do
  if [ "$(cat "$work/$id/verdict" 2>/dev/null)" = survived ] && [ -f "$equivalents" ] \
    && grep -q "^$id	" "$equivalents"; then
    echo "$id" >>"$work/proofs"
  fi
done <"$rows"
xargs -P "$jobs" -I{} bash -c '"$work/source/dv/mutants/prove_equivalent.sh" "$1" "$work/$1/proof" \
  >"$work/$1/proof.log" 2>&1; echo $? >"$work/$1/proof.rc"' _ {} <"$work/proofs"

# VERDICTS
results=$work/results.tsv
: >"$results"
while IFS=$'\t' read -r id file line class operator old new test; do
  verdict=$(cat "$work/$id/verdict" 2>/dev/null || echo no-verdict)
  clean=$(cat "$work/clean/$test.outcome" 2>/dev/null || echo missing)
  proof=""
  if [ "$clean" != passed ]; then
    verdict="no-verdict (clean run $clean)"
  elif [ "$verdict" = survived ] && [ -f "$waivers" ] && grep -q "^$id	" "$waivers"; then
    verdict=waived
  elif [ "$verdict" = survived ] && grep -qx "$id" "$work/proofs"; then
    proof=$(grep '^proved in' "$work/$id/proof.log" | tail -n 1)
    if [ "$(cat "$work/$id/proof.rc" 2>/dev/null)" = 0 ] && [ -n "$proof" ]; then
      verdict=equivalent
    else
      verdict="survived (equivalence proof failed, see $work/$id/proof.log)"
    fi
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$(cat "$work/$id/line" 2>/dev/null || echo "$line")" \
    "$old" "$new" "$test" "$verdict" >>"$results"
  case "$verdict" in
    killed) echo "PASS mutant.$id (killed by $test)" ;;
    waived) echo "PASS mutant.$id (survived $test, waived in dv/mutants/waivers.tsv)" ;;
    equivalent) echo "PASS mutant.$id (survived $test, equivalent: $proof)" ;;
    *) echo "FAIL mutant.$id ($verdict, $file:$line, $operator, $test, see $work/$id/run.log)" ;;
  esac
done <"$rows"

# TABLE
# The README's result table is copied from this file.
python3 - "$results" >"$work/results.rst" <<'EOF'
import sys
rows = [line.rstrip("\n").split("\t") for line in open(sys.argv[1]) if line.strip()]
print(".. list-table::\n   :header-rows: 1\n")
print("   * - Id\n     - Line\n     - Old\n     - New\n     - Test\n     - Verdict")
for mutant_id, path, number, old, new, test, verdict in rows:
    print(f"   * - {mutant_id}\n     - {path.split('/')[-1]}:{number}\n     - ``{old.strip()}``"
          f"\n     - ``{new.strip()}``\n     - {test}\n     - {verdict}")
EOF

total=$(wc -l <"$results")
killed=$(grep -c '	killed$' "$results")
proved=$(grep -c '	equivalent$' "$results")
waived=$(grep -c '	waived$' "$results")
failed=$((total - killed - proved - waived))
echo "$total mutants: $killed killed, $proved proved equivalent, $waived waived, $failed failed; results in $results"
[ "$total" -gt 0 ] && [ "$failed" -eq 0 ]
