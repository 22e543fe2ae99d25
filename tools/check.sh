#!/usr/bin/env bash
# Usage: tools/check.sh NAME LOG_DIR COMMAND...
set -u
name=$1
log_dir=$2
shift 2
mkdir -p "$log_dir"
log=$log_dir/$name.log
"$@" >"$log" 2>&1 </dev/null
rc=$?
if [ $rc -eq 0 ]; then
  echo "PASS $name"
  exit 0
fi
tail -n 25 "$log" | sed 's/^/  | /'
echo "FAIL $name (exit $rc, see $log)"
exit 1
