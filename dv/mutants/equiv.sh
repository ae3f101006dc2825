#!/usr/bin/env bash
# Equivalence check of one mutant
#
# Usage: dv/mutants/equiv.sh ID proves that the row's module and its mutant give the same outputs on every
# input sequence, both copies starting from the same state: first by induction over the signals of the same
# name, then with abc pdr from reset and zero flops. Exits non-zero unless proved. EQUIV_CFG names the package
# configuration that both copies take (CFG_GF256, at its field envelope), for a line that only a larger build
# elaborates. EQUIV_TIE=PORT with EQUIV_VALUES="4 5 6" ties an input to each value in turn and proves each
# by induction, for a mutant that only an illegal value of that input tells apart. EQUIV_DEPTH=N matches the
# ports alone and proves each output from the last N cycles of inputs, for a pipeline without feedback whose
# mutant changes internal signals that never reach an output.
set -euo pipefail
cd "$(dirname "$0")/../.."

id="$1"
table=dv/mutants/mutants.tsv
work="${MUTANT_WORK:-build/mutants}/equiv_$id"
row=$(grep -P "^$id\t" "$table") || { echo "equiv: no row $id"; exit 1; }
IFS=$'\t' read -r _ _ file line _ old new _ <<<"$row"
module=$(basename "$file" .sv)
cfg="${EQUIV_CFG:-}"
defines=""
case "$cfg" in
  "") ;;
  CFG_GF256) defines="-D NBL_GF_PMAX=8" ;;
  *) echo "equiv: unknown configuration $cfg"; exit 1 ;;
esac

# Copy the module, mutate the copy and rename it
rm -rf "$work"
mkdir -p "$work"
python3 dv/mutants/mutate.py apply . "$work/tree" "$file" "$line" "$old" "$new"
sed "0,/^module $module\b/s//module ${module}_mutant/" "$work/tree/$file" > "$work/${module}_mutant.sv"
gold="$file"

# Give both copies the chosen configuration
if [ -n "$cfg" ]; then
  grep -q "CFG = nbl_pkg::CFG_DEFAULT" "$file" || { echo "equiv: $module takes no CFG parameter"; exit 1; }
  gold="$work/$module.sv"
  sed "s/CFG = nbl_pkg::CFG_DEFAULT/CFG = nbl_pkg::$cfg/" "$file" > "$gold"
  sed -i "s/CFG = nbl_pkg::CFG_DEFAULT/CFG = nbl_pkg::$cfg/" "$work/${module}_mutant.sv"
fi

# Gather the modules below it, down to the leaves
children=""
pending="$file"
while [ -n "$pending" ]; do
  found=$( (grep -ohE "^\s*nbl_[a-z0-9_]+ (#|u_)" $pending || true) | awk '{print $1}' | sort -u)
  pending=""
  for child in $found; do
    case " $children " in *" $child "*) ;; *) children="$children $child"; pending="$pending rtl/$child.sv" ;; esac
  done
done
sources="rtl/nbl_pkg.sv $(for child in $children; do echo -n "rtl/$child.sv "; done)"
echo "equiv: $id on $module alone${cfg:+ at $cfg}, with $(echo $children | wc -w) child modules"

# Read the module's ports
yosys -q -p "read_slang -D SYNTHESIS $defines -Irtl $sources $gold --top $module; prep -top $module; write_json $work/ports.json"

# Prove by induction that every matching signal of the two copies stays equal, once per tied value
tie="${EQUIV_TIE:-}"
values="${EQUIV_VALUES:-}"
if [ -n "$tie" ]; then
  [ -n "$values" ] || { echo "equiv: EQUIV_TIE needs EQUIV_VALUES"; exit 1; }
  width=$(python3 -c "import json, sys; print(len(json.load(open(sys.argv[1]))['modules'][sys.argv[2]]['ports'][sys.argv[3]]['bits']))" \
    "$work/ports.json" "$module" "$tie") || { echo "equiv: $module has no input $tie"; exit 1; }
else
  values="free"
fi
depth="${EQUIV_DEPTH:-}"
hide=""
steps=2
if [ -n "$depth" ]; then
  hide="rename -hide gold/w:* gold/x:* %d; rename -hide gate/w:* gate/x:* %d"
  steps="$depth"
fi
proved=0
for value in $values; do
  tied=""
  if [ "$value" != free ]; then
    tied="delete -port gold/$tie gate/$tie; cd gold; connect -set $tie $width'd$value; cd ..; cd gate; connect -set $tie $width'd$value; cd .."
  fi
  cat > "$work/induct_$value.ys" <<YS
read_slang -D SYNTHESIS $defines -Irtl $sources $gold --top $module
prep -flatten -top $module
rename $module gold
design -stash gold
read_slang -D SYNTHESIS $defines -Irtl $sources $work/${module}_mutant.sv --top ${module}_mutant
prep -flatten -top ${module}_mutant
rename ${module}_mutant gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
$tied
$hide
memory_map
async2sync
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq $steps
equiv_induct
equiv_status -assert
YS
  if timeout "${EQUIV_TIMEOUT:-1800}" yosys -q -l "$work/induct_$value.log" -s "$work/induct_$value.ys" >/dev/null 2>&1 &&
    grep -q "Equivalence successfully proven" "$work/induct_$value.log"; then
    echo "equiv: $id proved by induction${depth:+ over $depth cycles}${tie:+ with $tie at $value}"
    proved=$((proved + 1))
  else
    echo "equiv: $id not proved by induction${tie:+ with $tie at $value}: $(grep -oE '[0-9]+ unproven' "$work/induct_$value.log" | tail -n 1 || echo 'no result')"
  fi
done
if [ "$proved" -eq "$(echo $values | wc -w)" ]; then
  rm -rf "$work/tree"
  echo "equiv: $id proved equivalent"
  exit 0
fi
if [ -n "$tie" ] || [ -n "$depth" ]; then
  echo "equiv: $id not proved"
  exit 1
fi

# Otherwise write a miter and prove it from reset
python3 dv/mutants/mutate.py miter "$work/ports.json" "$module" > "$work/miter.sv"
cat > "$work/equiv.sby" <<SBY
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL $defines -I $PWD/rtl $(for source in $sources; do echo -n "$PWD/$source "; done) $(realpath "$gold") ${module}_mutant.sv miter.sv --top nbl_equiv_miter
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
