#!/usr/bin/env bash
# Draw N mutant lines across the unit RTL files and append them to mutants.tsv.
# Usage: dv/mutants/draw.sh N [BASE]
# With BASE, a commit, only lines that the work tree adds since BASE are drawn,
# which is how a feature gets a draw of its own.
#
# Control rule: a line is control logic when it lies inside an always_ff or
# always_comb block (up to the end matching its begin) and holds an
# assignment or an if/case condition; every other line with an operator is
# datapath. Assertions and the simulation-only block are never drawn, and
# the fault on each line comes from the fixed operator list in candidates.py.
# Half of the draw comes from each pool, the rest from the other
# pool when one runs short. The draw is repeatable: shuf takes its random
# bytes from AES-CTR over zeros keyed by dv/mutants/seed.txt and the row count.
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:?usage: draw.sh N [BASE]}
base=${2:-}
table=dv/mutants/mutants.tsv
seed=$(cat dv/mutants/seed.txt)
work=build/mutants/draw
mkdir -p "$work"

if [ ! -f "$table" ]; then
  printf '# These are deliberate test bugs, each applied to a copy of the RTL and never to the product.\n' > "$table"
  printf '# A row that does not build or whose line is gone is commented out with its reason.\n' >> "$table"
  printf 'id\tfile\tline\told\tnew\tunit\ttest\tnote\n' >> "$table"
fi
rows=$(grep -vc -e '^#' -e '^id	' "$table" || true)

random_source() {
  openssl enc -aes-256-ctr -pass "pass:$seed-$rows-$1" -nosalt -pbkdf2 < /dev/zero 2> /dev/null
}

# Unit RTL files: everything under rtl/ but the packages and the top level,
# which belongs to no unit; common cells and RAM wrappers form one unit
find rtl -name '*.sv' ! -name '*_pkg.sv' ! -name gld_top.sv | sort > "$work/files.txt"
[ -s "$work/files.txt" ] || { echo "no unit RTL file to draw from"; exit 1; }

python3 dv/mutants/candidates.py "$table" < "$work/files.txt" > "$work/candidates.tsv"

# Lines added since BASE, as file and line number
if [ -n "$base" ]; then
  git diff -U0 "$base" -- rtl | awk '
    /^\+\+\+ b\// { file = substr($0, 7) }
    /^@@/ { split($3, range, ","); start = substr(range[1], 2); n = (range[2] == "") ? 1 : range[2]
            for (i = 0; i < n; i++) print file "\t" start + i }' > "$work/added.tsv"
  awk -F'\t' 'NR == FNR { added[$1 "\t" $2] = 1; next } ($2 "\t" $3) in added' \
    "$work/added.tsv" "$work/candidates.tsv" > "$work/candidates_added.tsv"
  mv "$work/candidates_added.tsv" "$work/candidates.tsv"
fi
grep -P '^control\t' "$work/candidates.tsv" | cut -f2- > "$work/control.tsv" || true
grep -P '^datapath\t' "$work/candidates.tsv" | cut -f2- > "$work/datapath.tsv" || true

half=$(( (count + 1) / 2 ))
shuf -n "$half" --random-source=<(random_source control) "$work/control.tsv" > "$work/drawn.tsv" || true
rest=$(( count - $(wc -l < "$work/drawn.tsv") ))
shuf -n "$rest" --random-source=<(random_source datapath) "$work/datapath.tsv" >> "$work/drawn.tsv" || true
rest=$(( count - $(wc -l < "$work/drawn.tsv") ))
if [ "$rest" -gt 0 ]; then
  grep -vxF -f "$work/drawn.tsv" "$work/control.tsv" \
    | shuf -n "$rest" --random-source=<(random_source refill) >> "$work/drawn.tsv" || true
fi

# Number the new rows after the last id in the table
last=$(awk -F'\t' '$1 ~ /^(# )?M[0-9]+$/ { n = substr($1, index($1, "M") + 1) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
awk -F'\t' -v OFS='\t' -v last="$last" '{ printf "M%03d\t%s\t%s\t%s\t%s\t%s\t\t\n", last + NR, $1, $2, $3, $4, $5 }' \
  "$work/drawn.tsv" >> "$table"
echo "drew $(wc -l < "$work/drawn.tsv") rows into $table"
