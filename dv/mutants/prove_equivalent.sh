#!/usr/bin/env bash
# Usage: dv/mutants/prove_equivalent.sh ID WORK_DIR
set -u -o pipefail
id=$1
work=$2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
timeout_s=${PROOF_TIMEOUT:-900}

IFS=$'\t' read -r file line old new < <(awk -F '\t' -v id="$id" -v OFS='\t' '$1 == id { print $2, $3, $6, $7 }' "$here/mutants.tsv")
IFS=$'\t' read -r context parameters registers depth < <(awk -F '\t' -v id="$id" -v OFS='\t' '$1 == id { print $2, $3, $4, $5 }' "$here/equivalent.tsv")
if [ -z "${file:-}" ] || [ -z "${context:-}" ] || [ -z "${depth:-}" ]; then
  echo "no row $id in mutants.tsv and equivalent.tsv"
  exit 1
fi
unit=$(basename "$file" .sv)
invariants=-
[ -f "$here/$id.svh" ] && invariants=$here/$id.svh

rm -rf "$work"
mkdir -p "$work/src"
work=$(cd "$work" && pwd)

# SOURCES
# Both copies read the RTL and the macro models without their assertion
# sections, which the prover's front end does not take.
strip() {
  sed '/^  \/\/ ASSERTIONS$/,/^endmodule/{/^endmodule/!d}' "$1" >"$2"
}
for source in "$root"/rtl/*.sv "$root"/dv/models/*.sv; do
  strip "$source" "$work/src/$(basename "$source")"
done
if [ "$context" != "$unit" ]; then
  cp "$here/$context.sv" "$work/src/"
fi

# MUTATED COPY
# The mutated unit is renamed, and so is the context around it, so that one
# read holds both copies.
python3 - "$root/$file" "$line" "$old" "$new" "$unit" "$work/mutated.sv" <<'PY' || exit 1
import re
import sys
path, number, old, new, unit, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5], sys.argv[6]
lines = open(path).read().split("\n")
if not (number <= len(lines) and lines[number - 1] == old):
    found = [index + 1 for index, text in enumerate(lines) if text == old]
    if len(found) != 1:
        sys.exit(f"line of the row not found in {path}")
    number = found[0]
lines[number - 1] = new
text = "\n".join(lines)
open(out, "w").write(re.sub(rf"\b{unit}\b", f"{unit}_mutant", text))
PY
strip "$work/mutated.sv" "$work/src/${unit}_mutant.sv"
if [ "$context" != "$unit" ]; then
  sed -e "s/\b$context\b/${context}_mutant/g" -e "s/\b$unit\b/${unit}_mutant/g" \
    "$here/$context.sv" >"$work/src/${context}_mutant.sv"
  # Only the context and the unit are renamed, so a context that reaches the
  # unit through another module would compare the original with itself.
  if ! grep -q "^ *${unit}_mutant\b" "$work/src/${context}_mutant.sv"; then
    echo "$context does not instantiate $unit itself"
    exit 1
  fi
fi

packages="$work/src/tw_pkg.sv $work/src/tw_reg_pkg.sv"
sources="$packages $(ls "$work"/src/*.sv | grep -v '/tw_pkg.sv$\|/tw_reg_pkg.sv$' | tr '\n' ' ')"
overrides=""
if [ "$parameters" != "-" ]; then
  for parameter in ${parameters//,/ }; do
    overrides="$overrides -G $parameter"
  done
fi

# CLOCK GATES
# A pass turns the gates on the free clock into enables of the registers and
# macro ports behind them, so a gate behind another gate (the group buffer's
# RAM behind the group clock) goes in the second pass, and a latch left after
# it fails the run. The hold value of each gate's latch is undefined, and it
# is set to the enable first, because the gate behind would otherwise read the
# outer gated clock in its enable. The second pass takes only registers
# without an enable, so the first one's enables are split off again.
declockgate="opt_expr -mux_undef t:\\\$dlatch %ci1:+[D] %ci1:+[Y] t:\\\$mux %i
formalff -declockgate
dffunmap
formalff -declockgate
opt_clean"

# MITER
# The unmutated context is read once on its own to list its ports and to
# check the registers that the row keeps apart.
cat >"$work/context.ys" <<EOF
read_slang --relax-enum-conversions $sources --top $context$overrides
prep -top $context
$declockgate
write_json $work/context.json
EOF
if ! yosys -q -l "$work/context.log" -s "$work/context.ys" >/dev/null 2>&1; then
  tail -n 5 "$work/context.log"
  exit 1
fi
python3 "$here/miter.py" "$work/context.json" "$context" "$parameters" "$registers" "$invariants" \
  "$work/src/tw_miter.sv" || exit 1

# PROOF
# The clock gates become enables of the registers behind them, so one clock
# remains. A read of the address written in the same cycle returns unknown
# data from a macro model, and that value is zero in both copies. The state
# of the two copies is then merged where the row does not keep it apart.
cat >"$work/miter.ys" <<EOF
read_slang --relax-enum-conversions $sources $work/src/tw_miter.sv --top tw_miter
prep -top tw_miter
$declockgate
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
setundef -zero
memory_unpack
dffunmap
opt_clean
write_rtlil $work/miter.il
EOF
if ! yosys -q -l "$work/miter.log" -s "$work/miter.ys" >/dev/null 2>&1; then
  tail -n 5 "$work/miter.log"
  exit 1
fi
python3 "$here/merge_state.py" "$work/miter.il" "$work/merged.il" "$registers" || exit 1

cat >"$work/proof.sby" <<EOF
[options]
mode prove
depth $depth

[engines]
smtbmc yices

[script]
read_rtlil merged.il
hierarchy -top tw_miter
memory_collect
opt -keepdc
opt_clean

[files]
$work/merged.il
EOF

start=$(date +%s)
(cd "$work" && TMPDIR=/tmp TERM=xterm timeout "$timeout_s" sby -f proof.sby -d proof >proof.log 2>&1)
rc=$?
seconds=$(($(date +%s) - start))
times >"$work/times"
cpu=$(tail -n 1 "$work/times" | awk '{ split($1, user, "[ms]"); split($2, kernel, "[ms]");
  printf "%.0f", 60 * (user[1] + kernel[1]) + user[2] + kernel[2] }')
tail -n 3 "$work/proof.log"
if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$work/proof.log"; then
  echo "proved in $seconds s, $cpu s of CPU time (k-induction, depth $depth)"
  exit 0
fi
echo "not proved (exit $rc after $seconds s)"
exit 1
