#!/usr/bin/env bash
# Run the mutant table against the unit tests
#
# Usage: dv/mutants/run.sh UNIT... runs every row of those units, and
# MUTANT_IDS="M10 M12" dv/mutants/run.sh runs the chosen rows. MUTANT_TEST
# replaces the test of the chosen rows, to try a shorter one. An equivalent
# row reruns the proof in its test column. A proof that the table lists as
# outside CI runs only with MUTANT_PROOFS=all or when MUTANT_IDS names it.
# Exits non-zero when a mutant survives, a proof fails or a row cannot be run.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
work="${MUTANT_WORK:-build/mutants}"
jobs="${MUTANT_JOBS:-4}"
limit="${MUTANT_TIMEOUT:-1200}"
proof_limit="${MUTANT_PROOF_TIMEOUT:-3600}"
proofs="${MUTANT_PROOFS:-ci}"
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
case "$proofs" in
  ci | all) ;;
  *) echo "mutants: MUTANT_PROOFS must be ci or all, not $proofs"; exit 1 ;;
esac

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

# Rerun the equivalence proof of one row, which counts only when equiv.sh exits 0 and says so
run_proof() {
  local id="$1" unit="$2" file="$3" line="$4" proof="$5"
  local log="$work/$id.log"
  local started=$SECONDS
  echo "mutants: $id ($unit, $file:$line) proof started: $proof" >&2

  # Take only EQUIV_ settings in front of equiv.sh on this row, so the command cannot name another row
  if ! [[ "$proof" =~ ^((EQUIV_[A-Z]+=(\"[A-Za-z0-9_.\ ]*\"|[A-Za-z0-9_.]+))\ )*dv/mutants/equiv\.sh\ $id$ ]]; then
    echo "mutants: $id proof command not understood: $proof" >&2
    echo "$id	$unit	error	0	0"
    return
  fi
  local rc=0 TIMEFORMAT='%0U %0S'
  # Give each step of the proof the whole time of the row, since equiv.sh limits every step on its own
  { time eval "MUTANT_WORK=\"$work\" EQUIV_TIMEOUT=\"${EQUIV_TIMEOUT:-$proof_limit}\" timeout $proof_limit env $proof" \
    >"$log" 2>&1 || rc=$?; } 2>"$work/$id.cpu"
  local cpu
  cpu=$(awk '{ print $1 + $2 }' "$work/$id.cpu")
  local result
  if [ "$rc" -eq 0 ] && grep -qx "equiv: $id proved equivalent" "$log"; then
    result=proved
  elif [ "$rc" -eq 124 ]; then
    result=timeout
  else
    result=unproved
  fi
  echo "mutants: $id $result after $((SECONDS - started)) s, $cpu s of CPU" >&2
  echo "$id	$unit	$result	$((SECONDS - started))	$cpu"
  rm -f "$work/$id.cpu"
}

# Send a row to its test or its proof
run_any() {
  if [ "$1" = proof ]; then
    run_proof "$2" "$3" "$4" "$5" "$9"
  else
    shift
    run_row "$@"
  fi
}
export -f run_row run_proof run_any
export work limit proof_limit

# Proofs that the table lists as too slow for CI, each with its last measured time
declare -A outside
while IFS= read -r note; do
  outside[${note%% *}]="${note#* }"
done < <(sed -nE 's/^# outside CI: (M[0-9]+) /\1 /p' "$table")

# Pick the rows by unit and id, skipping waived rows and the proofs kept outside CI
started=$SECONDS
: >"$work/unrun.tsv"
grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id unit file line kind old new test status reason; do
  [ -z "${*}" ] || case "$units" in *" $unit "*) ;; *) continue ;; esac
  [ -z "${MUTANT_IDS:-}" ] || case "$ids" in *" $id "*) ;; *) continue ;; esac
  mode=test
  case "${status:-}" in
    "") ;;
    waived)
      echo "mutants: $id waived: $reason" >&2
      continue
      ;;
    equivalent)
      [ -n "$trial" ] || mode=proof
      ;;
    *)
      echo "mutants: $id has an unknown status: $status" >&2
      echo "$id	$unit	error	0	0" >>"$work/unrun.tsv"
      continue
      ;;
  esac
  if [ "$mode" = proof ] && [ -n "${outside[$id]:-}" ] && [ "$proofs" != all ] && [ -z "${MUTANT_IDS:-}" ]; then
    echo "mutants: $id proved outside CI (${outside[$id]}), run with MUTANT_PROOFS=all: $test" >&2
    echo "$id	$unit	outside-ci	-	-" >>"$work/unrun.tsv"
    continue
  fi
  printf '%s\0' "$mode" "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "${trial:-$test}"
done | xargs -0 -r -n 9 -P "$jobs" bash -c 'run_any "$@"' _ | cat - "$work/unrun.tsv" | sort >"$work/results.tsv"

waived=$(grep -v '^#' "$table" | tail -n +2 | awk -F'\t' '$9 == "waived"' | wc -l)
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waived rows waived, at most 2 are allowed"
  exit 1
fi
killed=$(grep -c $'\tkilled\t' "$work/results.tsv")
proved=$(grep -c $'\tproved\t' "$work/results.tsv")
kept=$(grep -c $'\toutside-ci\t' "$work/results.tsv")
other=$(grep -vcE $'\t(killed|proved|outside-ci)\t' "$work/results.tsv")
echo "mutants: id, unit, result, wall and CPU seconds"
cat "$work/results.tsv"
echo "mutants: $waived waived (see the table)"
if [ "$kept" -gt 0 ]; then
  echo "mutants: $kept proofs not run here, because the table lists them as proved outside CI:"
  for id in $(awk -F'\t' '$3 == "outside-ci" { print $1 }' "$work/results.tsv"); do
    echo "mutants:   $id ${outside[$id]}: $(grep -P "^$id\t" "$table" | cut -f 8)"
  done
fi
echo "mutants: $((killed + proved + other)) rows in $((SECONDS - started)) s with $jobs at a time"
echo "mutants: $killed killed, $proved proved equivalent, $other failed"
[ "$other" -eq 0 ] && [ $((killed + proved)) -gt 0 ]
