#!/bin/bash
# Usage: dv/mutants/eqy/run_eqy.sh ID, from the repository root
set -u
id=$1
copy=build/mutant-verif/eqy/$id
rm -rf "$copy"
mkdir -p "$copy"
cp -r rtl "$copy/"

# MUTATED COPY
python3 - "$id" "$copy" <<'PY' || exit 1
import sys
sys.path.insert(0, "dv/scripts")
from run_mutant import apply_row, load_row
row = load_row("dv/mutants/mutants.tsv", sys.argv[1])
if row is None:
    sys.exit("FAIL eqy-%s: no such row" % sys.argv[1])
if not apply_row(row, sys.argv[2], "eqy-" + sys.argv[1]):
    sys.exit(1)
PY
if diff -q "rtl/$(awk -F'\t' -v id="$id" '$1 == id {print $2}' dv/mutants/mutants.tsv | sed 's|^rtl/||')" \
     "$copy/$(awk -F'\t' -v id="$id" '$1 == id {print $2}' dv/mutants/mutants.tsv)" > /dev/null; then
  echo "FAIL eqy-$id: the mutated copy does not differ from the product"
  exit 1
fi

# PROOFS
status=0
for config in dv/mutants/eqy/$id.eqy dv/mutants/eqy/${id}_*.eqy; do
  [ -e "$config" ] || continue
  name=$(basename "$config" .eqy)
  work=build/mutant-verif/eqy/run-$name
  TMPDIR=/tmp eqy -f -j 2 -d "$work" "$config" > "$work.log" 2>&1
  code=$?
  if [ $code -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work.log"; then
    echo "PASS eqy-$name"
  else
    echo "FAIL eqy-$name: eqy exit code $code, see $work.log"
    tail -n 5 "$work.log"
    status=1
  fi
done
exit $status
