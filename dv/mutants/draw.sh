#!/usr/bin/env bash
# Draws the mutant lines into dv/mutants/mutants.tsv.
#
# Usage: draw.sh            write the first 30 rows if the table does not exist yet
#        draw.sh --add N    append N rows, leaving every existing row as it is
#
# Every line of rtl/units that the operator list can fault is a candidate (see candidates.py).
# The candidates are shuffled once with a fixed random source, then taken in that order: first
# one control and one data line per unit, then more of each class, at most four rows per unit,
# until there are 15 of each.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
tests=dv/tests/tests.list
total=30
per_unit_max=4
add=0
if [ "${1:-}" = "--add" ]; then
  add=${2:?"--add needs a row count"}
fi

# Test that runs each unit's faults
declare -A unit_test=(
  [lk_hist]=top_ptrchase
  [lk_ftq]=top_recurse_irq_stall
  [lk_btb]=top_interp
  [lk_bp_dir]=top_loops
  [lk_bp_sel]=top_sort
  [lk_ras_ind]=top_recurse
  [lk_itlb]=top_vm_sv39_lat
  [lk_icache]=top_selfmod
  [lk_align]=top_straight
  [lk_dec]=top_straight
)
for unit in "${!unit_test[@]}"; do
  grep -q "^${unit_test[$unit]}[[:space:]]" "$tests" || {
    echo "draw.sh: test ${unit_test[$unit]} of $unit is not in $tests"
    exit 1
  }
done
test_map=$(for unit in "${!unit_test[@]}"; do printf '%s=%s ' "$unit" "${unit_test[$unit]}"; done)

if [ -f "$table" ] && [ "$add" -eq 0 ]; then
  echo "draw.sh: $table exists with $(grep -c '^m[0-9]' "$table") rows; rows are only added (--add N)"
  exit 0
fi

# Candidates of the committed RTL in a fixed order, then one shuffle. Local edits are left out so
# that every row names a line that others can find at the same commit.
candidates=$(mktemp)
source_tree=$(mktemp -d)
trap 'rm -rf "$candidates" "$source_tree"' EXIT
commit=$(git rev-parse --short HEAD)
git archive HEAD rtl/units | tar -x -C "$source_tree"
(cd "$source_tree" && LC_ALL=C python3 "$OLDPWD/dv/mutants/candidates.py" $(LC_ALL=C ls rtl/units/lk_*.sv)) \
  | shuf --random-source=<(yes langkawi) >"$candidates"
[ -s "$candidates" ] || { echo "draw.sh: no candidate lines"; exit 1; }

if [ ! -f "$table" ]; then
  {
    echo "# Deliberate one-line faults for the mutant run (make mutants). Each fault is applied only to"
    echo "# a copy of the tree under build/mutants and never to rtl/. Drawn by dv/mutants/draw.sh, and"
    echo "# rows are only ever added."
    printf 'id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest\n'
  } >"$table"
fi

# Pick rows
awk -F '\t' -v OFS='\t' -v total="$total" -v per_unit_max="$per_unit_max" -v add="$add" \
  -v test_map="$test_map" '
  BEGIN {
    count = split(test_map, pairs, " ")
    for (i = 1; i <= count; i++) {
      split(pairs[i], kv, "=")
      test_of[kv[1]] = kv[2]
      units[++nunits] = kv[1]
    }
  }
  FNR == NR {
    if ($1 ~ /^m[0-9]+$/) {
      taken[$4 SUBSEP $7] = 1
      id = substr($1, 2) + 0
      if (id > last_id) last_id = id
      have[$3]++
    }
    next
  }
  { cand[++n] = $0 }
  END {
    if (add > 0) {
      # Later draws: the class with fewer rows first
      for (i = 1; i <= n && add > 0; i++) {
        split(cand[i], f, "\t")
        if ((f[3] SUBSEP f[6]) in taken) continue
        other = f[2] == "control" ? "data" : "control"
        if (have[f[2]] > have[other]) continue
        emit(i)
        add--
      }
      for (i = 1; i <= n && add > 0; i++) {
        split(cand[i], f, "\t")
        if ((f[3] SUBSEP f[6]) in taken) continue
        emit(i)
        add--
      }
      if (add > 0) { print "draw.sh: candidates ran out" > "/dev/stderr"; exit 1 }
      exit 0
    }

    # First draw: one line of each class per unit
    for (i = 1; i <= n; i++) {
      split(cand[i], f, "\t")
      if (!((f[1] SUBSEP f[2]) in first)) first[f[1], f[2]] = i
    }
    half = total / 2
    for (u = 1; u <= nunits; u++) {
      unit = units[u]
      for (c = 0; c < 2; c++) {
        class = c ? "data" : "control"
        other = c ? "control" : "data"
        if ((unit SUBSEP class) in first) pick(first[unit, class])
        else if ((unit SUBSEP other) in first) second_of(unit, other)
      }
    }

    # Then in shuffled order up to half of each class
    for (i = 1; i <= n; i++) {
      split(cand[i], f, "\t")
      if (i in picked || per_unit[f[1]] >= per_unit_max || class_count[f[2]] >= half) continue
      pick(i)
    }
    if (class_count["control"] != half || class_count["data"] != half) {
      print "draw.sh: could not draw " half " lines of each class" > "/dev/stderr"
      exit 1
    }
    for (i = 1; i <= n; i++) if (i in picked) order[++rows] = i
    for (r = 1; r <= rows; r++) emit(order[r])
  }
  function pick(i) {
    split(cand[i], g, "\t")
    picked[i] = 1
    per_unit[g[1]]++
    class_count[g[2]]++
  }
  function second_of(unit, class,    i) {
    for (i = 1; i <= n; i++) {
      split(cand[i], g, "\t")
      if (g[1] == unit && g[2] == class && !(i in picked)) { pick(i); return }
    }
  }
  function emit(i,    f) {
    split(cand[i], f, "\t")
    taken[f[3] SUBSEP f[6]] = 1
    have[f[2]]++
    printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n", ++last_id, f[1], f[2], f[3], f[4], f[5], f[6], f[7], test_of[f[1]]
  }
' "$table" "$candidates" >>"$table"

echo "draw.sh: $table has $(grep -c '^m[0-9]' "$table") rows, drawn from the RTL of $commit"
