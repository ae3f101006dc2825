#!/usr/bin/env bash
# Run the mutant table against the unit tests
#
# Usage: dv/mutants/run.sh UNIT... runs every row of those units, and
# MUTANT_IDS="M10 M12" dv/mutants/run.sh runs the chosen rows. MUTANT_TEST
# replaces the test of the chosen rows, to try a shorter one. Exits non-zero
# when a mutant survives or a row cannot be run.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
work="${MUTANT_WORK:-build/mutants}"
jobs="${MUTANT_JOBS:-4}"
limit="${MUTANT_TIMEOUT:-1200}"
ids=" ${MUTANT_IDS:-} "
units=" $* "
trial="${MUTANT_TEST:-}"
mkdir -p "$work"
work=$(cd "$work" && pwd)

# Share the compiler cache of the test step, which make mutants exports, also when this script is run alone
if command -v ccache >/dev/null; then
  export CCACHE_DIR="${CCACHE_DIR:-$PWD/build/ccache}"
fi
[ -f "$table" ] || { echo "mutants: no table $table"; exit 1; }
command -v slang >/dev/null || { echo "mutants: slang not found"; exit 1; }
if [ -z "${*}" ] && [ -z "${MUTANT_IDS:-}" ]; then
  echo "mutants: name units or set MUTANT_IDS"
  exit 1
fi
if [ -n "$trial" ] && [ -z "${MUTANT_IDS:-}" ]; then
  echo "mutants: MUTANT_TEST needs MUTANT_IDS"
  exit 1
fi

# Run one row in its own copy of the tree
run_row() {
  local id="$1" unit="$2" file="$3" line="$4" kind="$5" old="$6" new="$7" test="$8"
  local copy="$work/$id"
  local log="$work/$id.log"
  local started=$SECONDS
  rm -rf "$copy" "$work/$id.logs"
  echo "mutants: $id ($unit, $file:$line) started: $test" >&2
  if ! python3 dv/mutants/mutate.py apply . "$copy" "$file" "$line" "$old" "$new" >"$log" 2>&1; then
    echo "mutants: $id line gone after $((SECONDS - started)) s" >&2
    echo "$id	$unit	gone	$((SECONDS - started))"
    rm -rf "$copy"
    return
  fi

  # Elaborate the whole design first, since a mutant that slang refuses cannot be synthesized
  if ! (cd "$copy" && slang -q -Irtl -f rtl/nbl.f --top nbl_top) >>"$log" 2>&1; then
    echo "mutants: $id no-build (slang) after $((SECONDS - started)) s" >&2
    echo "$id	$unit	no-build	$((SECONDS - started))"
    rm -rf "$copy"
    return
  fi

  # Stop the test at its first failing case, and compile with one job because MUTANT_JOBS rows run at once
  local rc=0 TIMEFORMAT='%0U %0S'
  { time eval "timeout $limit make -C \"$copy\" --no-print-directory $test BUILD=build STOP_FIRST=1 VERILATOR_JOBS=1" \
    >>"$log" 2>&1 || rc=$?; } 2>"$work/$id.cpu"
  local cpu
  cpu=$(awk '{ print $1 + $2 }' "$work/$id.cpu")

  # Keep the build and run logs of the copy
  mkdir -p "$work/$id.logs"
  (cd "$copy/build" 2>/dev/null && find . -name '*.log' -exec cp --parents {} "$work/$id.logs/" \;)

  # A build error is no kill. A kill is a failing check, a failed assertion or the cycle watchdog of the
  # testbench, in a run log, because the summaries of the make targets also count runs that ended without a result.
  local result
  local build_logs run_logs
  build_logs=$(find "$work/$id.logs" -name '*build*.log')
  run_logs=$(find "$work/$id.logs" -name '*.log' ! -name '*build*.log')
  if [ "$rc" -eq 0 ]; then
    result=survived
  elif [ "$rc" -eq 124 ]; then
    result=timeout
  elif [ -n "$build_logs" ] && grep -qsE '%Error|: error:|\*\*\* ' $build_logs; then
    result=no-build
  elif [ -n "$run_logs" ] && grep -qsE '\bFAIL\b|Assertion failed|watchdog: ' $run_logs; then
    result=killed
  else
    result=error
  fi
  echo "mutants: $id $result after $((SECONDS - started)) s, $cpu s of CPU" >&2
  echo "$id	$unit	$result	$((SECONDS - started))	$cpu"
  rm -rf "$copy" "$work/$id.cpu"
}
export -f run_row
export work limit

# Pick the rows by unit and id, skipping waived rows
started=$SECONDS
grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id unit file line kind old new test waiver; do
  [ -z "${*}" ] || case "$units" in *" $unit "*) ;; *) continue ;; esac
  [ -z "${MUTANT_IDS:-}" ] || case "$ids" in *" $id "*) ;; *) continue ;; esac
  if [ -n "${waiver:-}" ]; then
    echo "mutants: $id waived" >&2
    continue
  fi
  printf '%s\0' "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "${trial:-$test}"
done | xargs -0 -r -n 8 -P "$jobs" bash -c 'run_row "$@"' _ | sort >"$work/results.tsv"

waived=$(grep -v '^#' "$table" | tail -n +2 | awk -F'\t' '$9 != ""' | wc -l)
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived rows waived, at most 2 are allowed"
  exit 1
fi
killed=$(grep -c $'\tkilled\t' "$work/results.tsv")
other=$(grep -vc $'\tkilled\t' "$work/results.tsv")
echo "mutants: id, unit, result, wall and CPU seconds"
cat "$work/results.tsv"
echo "mutants: $waived waived as equivalent (see the table)"
echo "mutants: $((killed + other)) rows in $((SECONDS - started)) s with $jobs at a time"
echo "mutants: $killed passed, $other failed"
[ "$other" -eq 0 ] && [ "$killed" -gt 0 ]
