#!/usr/bin/env bash
# Equivalence check of one mutant
#
# Usage: dv/mutants/equiv.sh ID proves with abc pdr that the row's module and its mutant give the same outputs
# on every input sequence from reset, both copies starting from zero flops. Exits non-zero unless proved.
set -euo pipefail
cd "$(dirname "$0")/../.."

id="$1"
table=dv/mutants/mutants.tsv
work="${MUTANT_WORK:-build/mutants}/equiv_$id"
row=$(grep -P "^$id\t" "$table") || { echo "equiv: no row $id"; exit 1; }
IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"
module=$(basename "$file" .sv)

# Copy the module, mutate the copy and rename it
rm -rf "$work"
mkdir -p "$work"
python3 dv/mutants/mutate.py apply . "$work/tree" "$file" "$line" "$old" "$new"
sed "0,/^module $module\b/s//module ${module}_mutant/" "$work/tree/$file" > "$work/${module}_mutant.sv"
children=$( (grep -oE "^\s*nbl_[a-z0-9_]+ (#|u_)" "$file" || true) | awk '{print $1}' | sort -u)
sources="rtl/nbl_pkg.sv $(for child in $children; do echo -n "rtl/$child.sv "; done)"
echo "equiv: $id on $module alone, with $(echo $children | wc -w) child modules"

# Write the miter from the module's ports
yosys -q -p "read_slang -D SYNTHESIS -Irtl $sources $file --top $module; prep -top $module; write_json $work/ports.json"
python3 dv/mutants/mutate.py miter "$work/ports.json" "$module" > "$work/miter.sv"

# Prove it
cat > "$work/equiv.sby" <<SBY
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I $PWD/rtl $(for source in $sources $file; do echo -n "$PWD/$source "; done) ${module}_mutant.sv miter.sv --top nbl_equiv_miter
prep -flatten -top nbl_equiv_miter
memory_map
setundef -init -zero

[files]
${module}_mutant.sv
miter.sv
SBY
rm -rf "$work/tree"
(cd "$work" && timeout "${EQUIV_TIMEOUT:-1800}" sby -f equiv.sby > sby.log 2>&1) || true
if grep -q "DONE (PASS" "$work/equiv/logfile.txt" 2>/dev/null; then
  echo "equiv: $id proved equivalent"
else
  echo "equiv: $id not proved: $(grep -oE 'DONE \([A-Z]+' "$work/equiv/logfile.txt" 2>/dev/null || echo 'no result')"
  exit 1
fi
