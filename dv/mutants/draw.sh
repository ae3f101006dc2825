#!/usr/bin/env bash
# Draw mutant lines across units
#
# Usage: dv/mutants/draw.sh SEED COUNT UNIT... appends COUNT rows to the table, half of them on control
# lines unless DRAW_CONTROL sets the number of control rows. DRAW_SINCE=COMMIT keeps only the lines added or
# changed since that commit, as git diff -U0 COMMIT lists them. For example, DRAW_SINCE=589dfcb
# dv/mutants/draw.sh 10 8 host stage draws 8 rows on the lines of those units changed after 589dfcb.
set -euo pipefail
cd "$(dirname "$0")/../.."

seed="$1"
count="$2"
shift 2
table=dv/mutants/mutants.tsv

# Map each unit to its RTL files and its test target
unit_files() {
  case "$1" in
    cnu) ls rtl/nbl_cnu*.sv rtl/nbl_basis*.sv rtl/nbl_recover.sv ;;
    vnu) ls rtl/nbl_vnu*.sv rtl/nbl_rsel.sv rtl/nbl_vec_pack.sv rtl/nbl_vec_unpack.sv ;;
    app) ls rtl/nbl_app.sv rtl/nbl_perm*.sv ;;
    dma) ls rtl/nbl_dma*.sv ;;
    core) ls rtl/nbl_core*.sv rtl/nbl_ctrl*.sv rtl/nbl_code*.sv ;;
    stage) ls rtl/nbl_ratemat.sv rtl/nbl_symllr.sv rtl/nbl_enc*.sv rtl/nbl_out.sv ;;
    host) ls rtl/nbl_host*.sv ;;
    *) echo "draw: unknown unit $1" >&2; exit 1 ;;
  esac
}

# Test command that runs against each unit's mutants
unit_test() {
  case "$1" in
    cnu) echo "test_cnu CNU_CONFIGS=16-6" ;;
    vnu) echo "test_vnu VNU_CONFIGS=8-16-6 RSEL_CONFIGS=8-16-6" ;;
    app) echo "test_app APP_CONFIGS=8-16-6" ;;
    dma) echo "test_dma" ;;
    core) echo "test_core CORE_CONFIGS=8-16-6 CORE_FRAMES=g64_z21:8 'CORE_CASES_8-16-6=core_g64_z8_r2:0 core_g64_z21:0 core_g16_z8_r1:0 tie_g64_z21:0 et_g64_z21:0 punct_g64_z21:0'" ;;
    stage) echo "test_stage STAGE_CONFIGS=8-16-6" ;;
    host) echo "test_host HOST_CONFIGS=8-16-6" ;;
  esac
}

# List the line numbers that a file added or changed since DRAW_SINCE, from the hunk headers of git diff
changed_lines() {
  git diff -U0 "$DRAW_SINCE" -- "$1" | awk '
    /^@@/ {
      split($3, added, ",")
      first = substr(added[1], 2) + 0
      count = (2 in added) ? added[2] + 0 : 1
      for (n = first; n < first + count; n++) printf "%d ", n
    }'
}

# List candidate lines: statements inside always blocks and assigns, no assertions
candidates() {
  for unit in "$@"; do
    for file in $(unit_files "$unit"); do
      local keep=all
      if [ -n "${DRAW_SINCE:-}" ]; then
        keep=$(changed_lines "$file")
        [ -n "$keep" ] || continue
      fi
      awk -v f="$file" -v u="$unit" -v keep="$keep" '
        BEGIN { if (keep != "all") { n = split(keep, list, " "); for (i = 1; i <= n; i++) wanted[list[i]] = 1 } }
        /ifndef SYNTHESIS/ { skip = 1 }
        /endif/ { if (skip) { skip = 0; next } }
        skip { next }
        keep != "all" && !(FNR in wanted) { next }
        /^\s*\/\// { next }
        /(<=|=|if \(|\?)/ && !/localparam|parameter|typedef|input|output|logic \[|function|import/ {
          printf "%s\t%s:%d:%s\n", u, f, NR, $0
        }' "$file"
    done
  done
}

if [ -n "${DRAW_SINCE:-}" ]; then
  git rev-parse --verify -q "$DRAW_SINCE^{commit}" >/dev/null || { echo "draw: DRAW_SINCE $DRAW_SINCE is no commit" >&2; exit 1; }
fi

if [ ! -f "$table" ]; then
  echo "# Deliberate test bugs: each row is a one-line fault that dv/mutants/run.sh plants in a copy of the RTL" > "$table"
  printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\tstatus\treason\n' >> "$table"
fi

# Number new rows after the highest id, counting rows that left the table, so no id is reused
next_id=$(sed -E 's/^# removed (M[0-9]+).*/\1/' "$table" | grep -E '^M[0-9]+' |
  awk -F'\t' '{ n = substr($1, 2) + 0; if (n >= top) top = n + 1 } END { print top + 0 }')

# Record the draw, shuffle with a fixed seed, then let the operator list pick the faults
echo "# draw: seed $seed, $count rows, units $*${DRAW_SINCE:+, lines changed since $DRAW_SINCE}" >> "$table"
candidates "$@" \
  | shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null) \
  | python3 dv/mutants/mutate.py draw "$count" "$next_id" "${DRAW_CONTROL:-}" "$table" \
  | while IFS=$'\t' read -r id unit rest; do
      printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$rest" "$(unit_test "$unit")"
    done >> "$table"
echo "draw: table now has $(($(grep -vc '^#' "$table") - 1)) rows"
