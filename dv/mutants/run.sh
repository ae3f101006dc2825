#!/usr/bin/env bash
# Run the mutant table against the unit tests
#
# Usage: dv/mutants/run.sh UNIT... runs every row of those units. Exits non-zero
# when a mutant survives or a row cannot be run.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
work=build/mutants
jobs="${MUTANT_JOBS:-4}"
mkdir -p "$work"
[ -f "$table" ] || { echo "mutants: no table $table"; exit 1; }

# Run one row in its own copy of the tree
run_row() {
  local id="$1" unit="$2" file="$3" line="$4" kind="$5" old="$6" new="$7" test="$8"
  local copy="$work/$id"
  rm -rf "$copy"
  if ! python3 dv/mutants/mutate.py apply . "$copy" "$file" "$line" "$old" "$new" >"$work/$id.log" 2>&1; then
    echo "$id	$unit	gone"
    return
  fi
  # A compile error in any log means the mutant did not build
  local rc=0
  eval "timeout 2400 make -C \"$copy\" --no-print-directory $test BUILD=build" >>"$work/$id.log" 2>&1 || rc=$?
  if [ "$rc" -eq 0 ]; then
    echo "$id	$unit	survived"
  elif [ "$rc" -eq 124 ]; then
    echo "$id	$unit	timeout"
  elif grep -rqs --include='*.log' '%Error: Exiting due to' "$copy/build" "$work/$id.log"; then
    echo "$id	$unit	no-build"
  else
    echo "$id	$unit	killed"
  fi
  rm -rf "$copy"
}
export -f run_row
export work

units=" $* "
grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id unit file line kind old new test waiver; do
  if [ -n "${waiver:-}" ]; then
    echo "$id	$unit	waived" >&2
    continue
  fi
  case "$units" in *" $unit "*) printf '%s\0' "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$test" ;; esac
done | xargs -0 -n 8 -P "$jobs" bash -c 'run_row "$@"' _ | sort > "$work/results.tsv"

waived=$(grep -v '^#' "$table" | tail -n +2 | awk -F'\t' '$9 != ""' | wc -l)
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived rows waived, at most 2 are allowed"
  exit 1
fi
killed=$(grep -c $'\tkilled$' "$work/results.tsv")
other=$(grep -vc $'\tkilled$' "$work/results.tsv")
cat "$work/results.tsv"
echo "mutants: $waived waived as equivalent (see the table)"
echo "mutants: $killed passed, $other failed"
[ "$other" -eq 0 ] && [ "$killed" -gt 0 ]
