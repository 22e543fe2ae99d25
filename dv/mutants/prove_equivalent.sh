#!/usr/bin/env bash
# Usage: dv/mutants/prove_equivalent.sh ID WORK_DIR
# Proves with eqy that the row's mutant of its module equals the module, at
# the parameters that equivalent.tsv gives for the row.
set -u -o pipefail
id=$1
work=$2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)

IFS=$'\t' read -r file line old new < <(awk -F '\t' -v id="$id" -v OFS='\t' '$1 == id { print $2, $3, $6, $7 }' "$here/mutants.tsv")
params=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$here/equivalent.tsv")
if [ -z "${file:-}" ] || [ -z "$params" ]; then
  echo "no row $id in mutants.tsv and equivalent.tsv"
  exit 1
fi
top=$(basename "$file" .sv)

rm -rf "$work"
mkdir -p "$work"
cp "$root/rtl/tw_pkg.sv" "$root/$file" "$work/"
python3 - "$work/$top.sv" "$line" "$old" "$new" "$work/${top}_mutant.sv" <<'PY' || exit 1
import sys
path, number, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
lines = open(path).read().split("\n")
if not (number <= len(lines) and lines[number - 1] == old):
    found = [index + 1 for index, text in enumerate(lines) if text == old]
    if len(found) != 1:
        sys.exit(f"line of the row not found in {path}")
    number = found[0]
lines[number - 1] = new
open(out, "w").write("\n".join(lines))
PY

# The proof reads the logic only: both copies lose their assertion section,
# which the synthesis front end does not take.
for copy in "$work/$top.sv" "$work/${top}_mutant.sv"; do
  sed -i '/^  \/\/ ASSERTIONS/,/^endmodule/{/^endmodule/!d}' "$copy"
done

overrides=""
for param in $params; do
  overrides="$overrides -G $param"
done
cat >"$work/proof.eqy" <<CFG
[gold]
read_slang tw_pkg.sv $top.sv --top $top$overrides
prep -top $top

[gate]
read_slang tw_pkg.sv ${top}_mutant.sv --top $top$overrides
prep -top $top

[strategy simple]
use sat
depth 2
CFG
cd "$work" && eqy -j "${JOBS:-4}" -f proof.eqy >proof.log 2>&1
rc=$?
tail -n 3 "$work/proof.log"
exit $rc
