#!/usr/bin/env bash
# Runs testbenches in the simulator of record (poppy) and in Verilator.
# Usage: tools/run_tests.sh BUILD_DIR TB_NAME...
# Each dv/tb/NAME holds files.f and runs.txt ("RUN_NAME SEED +plusargs" a line).
# A run passes when the simulator exits 0 and the log holds "TB PASS". Verilator
# runs with a raised error limit so that its log shows every mismatch; it then
# exits 0 after an $error or a failed assertion, so any "%Error" line fails the run.
# A run that prints "PYCHECK" has written +OUT_FILE for dv/tb/NAME/check.py,
# which must then exist, exit 0 and print "TB PASS" as well.
# Verilator builds count line, branch and cover-point coverage unless
# COVERAGE=0 or a file dv/tb/NAME/coverage_off (which gives the reason), and
# each run writes its counts to BUILD_DIR/coverage.
# SIMULATORS="verilator" (or "poppy") runs one of the two only.
# A run named in dv/tb/NAME/known_failing.txt ("RUN_NAME reason" a line) is a
# test that fails on a known issue: it still runs, and a failure is reported
# as KNOWN-FAIL with its reason and counts neither as passed nor as failed.
set -u
build=$1
shift
jobs=${JOBS:-$(nproc)}
simulators=${SIMULATORS:-poppy verilator}
mkdir -p "$build/logs" "$build/coverage"
coverage_options=""
[ "${COVERAGE:-1}" = 0 ] || coverage_options="--coverage-line --coverage-user"

# Verilator builds share the cores a few at a time, because the 64-channel
# ones need several GB each. Those are started first, as they take longest.
build_jobs=$((jobs < 4 ? jobs : 4))
build_slots=$(((jobs + 3) / 4))

build_verilator() {
  local tb=$1 dir=$build/verilator/$1 counters=$coverage_options
  mkdir -p "$dir"
  [ ! -f dv/tb/"$tb"/coverage_off ] || counters=""
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -j "$build_jobs" -Irtl -f dv/tb/"$tb"/files.f --top-module tb_"$tb" \
    -Mdir "$dir" -o sim $counters ${VERILATOR_EXTRA:-} >"$build/logs/$tb.verilator.build.log" 2>&1
}

run_one() {
  local sim=$1 tb=$2 run=$3 seed=$4
  shift 4
  local log=$build/logs/$tb.$run.$sim.log rc
  local out=$build/logs/$tb.$run.$sim.out
  rm -f "$out" "$log.check" "$build/coverage/$tb.$run.dat"
  if [ "$sim" = poppy ]; then
    timeout 1500 poppy sim -Irtl -f dv/tb/"$tb"/files.f --top tb_"$tb" --seed "$seed" "$@" \
      +OUT_FILE="$out" >"$log" 2>&1
    rc=$?
  else
    if [ ! -x "$build/verilator/$tb/sim" ]; then
      echo "FAIL $tb.$run.$sim (no build, see $build/logs/$tb.verilator.build.log)"
      return 1
    fi
    timeout 1500 "$build/verilator/$tb/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+error+limit+1000 +verilator+coverage+file+"$build/coverage/$tb.$run.dat" \
      "$@" +OUT_FILE="$out" >"$log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q '%Error' "$log"; then
      rc=1
    fi
  fi
  if [ $rc -eq 0 ] && grep -q "^PYCHECK" "$log"; then
    if [ -f dv/tb/"$tb"/check.py ] && /usr/bin/python3 dv/tb/"$tb"/check.py "$out" >"$log.check" 2>&1 &&
      grep -q "TB PASS" "$log.check"; then
      :
    else
      rc=1
    fi
    cat "$log.check" >>"$log" 2>/dev/null
  fi
  local reason=""
  if [ -f dv/tb/"$tb"/known_failing.txt ]; then
    reason=$(awk -v run="$run" '$1 == run { $1 = ""; sub(/^ /, ""); print; exit }' dv/tb/"$tb"/known_failing.txt)
  fi
  if [ $rc -eq 0 ] && grep -q "TB PASS" "$log"; then
    echo "PASS $tb.$run.$sim${reason:+ (listed as known failing, now passes)}"
  elif [ -n "$reason" ]; then
    echo "KNOWN-FAIL $tb.$run.$sim ($reason; see $log)"
  else
    echo "FAIL $tb.$run.$sim (exit $rc, see $log)"
    return 1
  fi
}
export -f run_one

export -f build_verilator
export build build_jobs coverage_options
case " $simulators " in
  *" verilator "*)
    printf '%s\n' "$@" | awk '/64/ { print; next } { rest[++n] = $0 } END { for (i = 1; i <= n; i++) print rest[i] }' |
      xargs -r -P "$build_slots" -I {} bash -c 'build_verilator {}' &
    ;;
esac

# The simulator of record's runs go ahead while Verilator builds, and the
# Verilator runs follow once every build has ended.
list=$build/runs.list
: >"$list"
for sim in $simulators; do
  for tb in "$@"; do
    while read -r run seed args; do
      case "$run" in '' | '#'*) continue ;; esac
      echo "$sim $tb $run $seed${args:+ $args}" >>"$list"
    done <dv/tb/"$tb"/runs.txt
  done
done

results=$build/results.txt
grep '^poppy ' "$list" | xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$results"
wait
grep '^verilator ' "$list" | xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee -a "$results"
passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
known=$(grep -c '^KNOWN-FAIL' "$results")
expected=$(wc -l <"$list")
if [ $((passed + failed + known)) -ne "$expected" ]; then
  failed=$((expected - passed - known))
fi
[ "$known" -eq 0 ] || echo "$known runs failed on known issues (KNOWN-FAIL lines above)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
