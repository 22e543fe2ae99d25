#!/usr/bin/env bash
# Usage: dv/mutants/run_mutants.sh TABLE WORK_DIR [ID...]
set -u -o pipefail
table=$1
work=$2
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
timeout_s=${MUTANT_TIMEOUT:-1200}
waivers=$root/dv/mutants/waivers.tsv
mkdir -p "$work"
work=$(cd "$work" && pwd)
results=$work/results.tsv
: >"$results"

wanted() {
  [ $# -eq 1 ] && return 0
  local id=$1 other
  shift
  for other in "$@"; do
    [ "$other" = "$id" ] && return 0
  done
  return 1
}

waived() {
  [ -f "$waivers" ] && grep -q "^$1	" "$waivers"
}

# Each mutant gets a fresh copy of the tree, so the design is never touched.
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local tree=$work/$id/tree log=$work/$id/run.log
  rm -rf "$work/$id"
  mkdir -p "$tree"
  rsync -a --exclude /build --exclude /.git "$root/" "$tree/"

  if ! python3 - "$tree/$file" "$line" "$old" "$new" <<'EOF'; then
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if number > len(lines) or lines[number - 1] != old:
    sys.exit(1)
lines[number - 1] = new
open(path, "w").write("\n".join(lines))
EOF
    echo stale
    return
  fi

  if ! make -C "$tree" --no-print-directory tb-build-"$test" >"$log" 2>&1; then
    echo no-build
    return
  fi

  timeout "$timeout_s" make -C "$tree" --no-print-directory test-"$test" >>"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ]; then
    echo survived
  elif [ $rc -eq 124 ]; then
    echo timeout
  elif grep '^FAIL ' "$log" | grep -qv '(exit 124,\|(no build'; then
    echo killed
  else
    echo no-verdict
  fi
}

while IFS=$'\t' read -r id file line class operator old new test; do
  case "$id" in '' | '#'* | id) continue ;; esac
  wanted "$id" "$@" || continue
  verdict=$(run_one "$id" "$file" "$line" "$old" "$new" "$test" </dev/null)
  if [ "$verdict" = survived ] && waived "$id"; then
    verdict=waived
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$test" "$verdict" >>"$results"
  case "$verdict" in
    killed | waived) echo "PASS mutant.$id ($verdict by $test)" ;;
    *) echo "FAIL mutant.$id ($verdict, $file:$line, $operator, see $work/$id/run.log)" ;;
  esac
done <"$table"

killed=$(grep -c '	killed$' "$results")
total=$(wc -l <"$results")
echo "$killed of $total mutants killed, results in $results"
[ "$total" -gt 0 ] && ! cut -f5 "$results" | grep -qv '^killed$\|^waived$'
