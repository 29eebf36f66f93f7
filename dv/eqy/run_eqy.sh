#!/bin/bash
# Usage: dv/eqy/run_eqy.sh NAME, from the repository root
set -u
name=$1
base=${EQY_BASE:-d7bb93c1202eab1fa3aac57c0904855071be5891}
config=dv/eqy/$name.eqy
work=build/eqy/run-$name
[ -f "$config" ] || { echo "FAIL eqy-$name: no such proof $config"; exit 1; }
command -v eqy >/dev/null || { echo "FAIL eqy-$name: missing tool eqy"; exit 1; }

# GOLD RTL
rm -rf build/eqy/gold
mkdir -p build/eqy/gold
git archive "$base" rtl | tar -x -C build/eqy/gold || { echo "FAIL eqy-$name: no RTL at $base"; exit 1; }

# BLACK BOXES
# The proofs hold the modules below the top as black boxes, which is sound only while their
# files are those of the base revision. With a black box, every RTL file the gate reads but the
# top's own must be.
gate=$(sed -n '/^\[gate\]/,/^\[/p' "$config")
top=$(echo "$gate" | sed -n 's/.*--top \([A-Za-z0-9_]*\).*/\1/p' | head -1)
echo "$gate" | grep -q -- "--blackboxed-module" || gate=""
for file in $(echo "$gate" | grep -o 'rtl/[A-Za-z0-9_]*\.v' | sort -u); do
  [ "$file" = "rtl/$top.v" ] && continue
  git diff --quiet "$base" -- "$file" || { echo "FAIL eqy-$name: $file differs from $base"; exit 1; }
done

# PROOF
TMPDIR=/tmp eqy -f -j "${EQY_JOBS:-2}" -d "$work" "$config" > "$work.log" 2>&1
code=$?
if [ $code -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work.log"; then
  echo "PASS eqy-$name"
else
  echo "FAIL eqy-$name: eqy exit code $code, see $work.log"
  tail -n 5 "$work.log"
  exit 1
fi
