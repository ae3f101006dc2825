#!/usr/bin/env bash
# Refresh the mutant table after an RTL change
#
# Usage: dv/mutants/redraw.sh SEED follows every row whose text moved to another line, retires every row
# whose text is gone, and draws for each unit as many new rows of each kind as it lost.
set -euo pipefail
cd "$(dirname "$0")/../.."

seed="$1"
table=dv/mutants/mutants.tsv
lost=$(mktemp)
trap 'rm -f "$lost"' EXIT

# Renumber and retire rows
python3 dv/mutants/mutate.py refresh "$table" > "$lost"
if [ ! -s "$lost" ]; then
  echo "redraw: every row still has its text"
  exit 0
fi

# Draw replacements unit by unit
while IFS=$'\t' read -r unit count control; do
  echo "redraw: $unit lost $count rows, $control of them on control lines"
  DRAW_CONTROL="$control" dv/mutants/draw.sh "$seed" "$count" "$unit"
done < "$lost"
echo "redraw: run the new rows with MUTANT_IDS=\"...\" dv/mutants/run.sh, then set each row's test to the shortest one that kills it"
