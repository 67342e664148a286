#!/usr/bin/env bash
# Runs the rows of dv/mutants/mutants.tsv, each fault on its own copy of the tree.
#
# Usage: run.sh [UNIT...]     every unit of the table when none is given
#
# A row is killed when its test fails through the testbench after the design has built: an
# $error, a failed assertion, a mismatch against the golden path or the cycle watchdog. A design
# that does not build, a wall-clock time-out or a simulator crash is never a kill. Each test is
# first run on an unchanged copy, and a row whose test fails there cannot be judged. A surviving
# row listed in equivalent.tsv counts only when its faulty module is proved equal once more.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
equivalents=${MUTANT_EQUIVALENTS:-dv/mutants/equivalent.tsv}
tests=dv/tests/tests.list
main_build=${BUILD:-build}
out=${MUTANT_BUILD:-$main_build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
limit=${MUTANT_TIMEOUT:-900}
tree=${MUTANT_TREE:-work}
max_waivers=2

# Each copy is its own make project, so nothing of a calling make may reach it
unset MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES

[ -f "$table" ] || { echo "run.sh: no table $table"; exit 1; }
case "$tree" in work | head) ;; *) echo "run.sh: MUTANT_TREE is work or head"; exit 1 ;; esac
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Rows of the selected units
units=" $* "
rows=$(awk -F '\t' -v units="$units" \
  '$1 ~ /^[mt][0-9]+$/ && (units ~ /^ *$/ || index(units, " " $2 " ")) { print $1 }' "$table")
[ -n "$rows" ] || { echo "run.sh: no rows for units:$units"; exit 1; }
row_tests=$(awk -F '\t' -v rows=" $(echo $rows) " 'index(rows, " " $1 " ") { print $9 }' "$table" |
  sort -u)

# Waivers
declare -A waived=()
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    case "$id" in '' | '#'*) continue ;; esac
    [ -n "${reason// /}" ] || { echo "run.sh: waiver of $id has no reason"; exit 1; }
    waived[$id]=$reason
  done <"$waivers"
fi
if [ "${#waived[@]}" -gt "$max_waivers" ]; then
  echo "run.sh: ${#waived[@]} waivers in $waivers, at most $max_waivers are allowed"
  exit 1
fi

# Rows held to be equivalent, each proved again whenever it survives
if [ -f "$equivalents" ]; then
  while IFS=$'\t' read -r id reason; do
    case "$id" in '' | '#'*) continue ;; esac
    [ -n "${reason// /}" ] || { echo "run.sh: equivalent row $id has no reason"; exit 1; }
  done <"$equivalents"
  equivalents=$(cd "$(dirname "$equivalents")" && pwd)/$(basename "$equivalents")
else
  equivalents=/dev/null
fi

# Kernel images and golden traces, shared by every copy
base=$out/base
mkdir -p "$base"
for folder in sw golden; do
  if [ -d "$main_build/$folder" ] && [ ! -d "$base/$folder" ]; then
    cp -a "$main_build/$folder" "$base/"
  fi
done
while read -r mark args; do
  [ "$mark" = "!" ] || continue
  echo "preparing: make $args"
  if ! (export BUILD=$base && eval make --no-print-directory "$args") >"$out/prepare.log" 2>&1; then
    tail -n 20 "$out/prepare.log"
    echo "run.sh: preparation failed"
    exit 1
  fi
done <"$tests"

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  if [ "$MUTANT_RUN_TREE" = head ]; then
    git archive HEAD | tar -x -C "$1"
  else
    rsync -a --exclude=/build/ --exclude=/.git/ --exclude=__pycache__/ ./ "$1/"
  fi
}

# Make arguments of a test
test_args() {
  awk -v name="$1" '$1 == name { $1 = ""; sub(/^ +/, ""); print; exit }' "$MUTANT_RUN_TESTS"
}

# Testbench top and file list of a test: the top-level runs use tb_ifu and dv/tb.f (dv/dv.mk)
test_bench() {
  local top list
  if [[ "$1" == run-* ]]; then
    echo "tb_ifu dv/tb.f"
    return
  fi
  top=$(grep -o 'TOP=[A-Za-z0-9_]*' <<<"$1" | head -n 1)
  list=$(grep -o 'FILELIST=[^ ]*' <<<"$1" | head -n 1)
  echo "${top#TOP=} ${list#FILELIST=}"
}

# Builds the testbench of test $2 in copy $1 without running it. The simulator's own build
# target is used where tools/tools.mk has one; else the lint elaboration of the design stands in,
# and the test must show that its testbench started before a failure counts.
build_test() (
  local dir=$1 args top list
  args=$(test_args "$2")
  read -r top list <<<"$(test_bench "$args")"
  cd "$dir" || return 1
  if make -n --no-print-directory tools-sim-build TOP="$top" FILELIST="$list" >/dev/null 2>&1; then
    echo "build: simulator"
    make --no-print-directory tools-sim-build TOP="$top" FILELIST="$list"
  else
    echo "build: lint elaboration"
    make --no-print-directory lint-slang
  fi
)

# Runs test $2 in copy $1 and prints: outcome (pass, fail, timeout, error) and a detail
run_test() {
  local dir=$1 test=$2 args status top list tb_log="" started=1 detail exact
  args=$(test_args "$test")
  if [ -z "$args" ]; then
    printf 'error\ttest %s is not in %s\n' "$test" "$MUTANT_RUN_TESTS"
    return
  fi
  read -r top list <<<"$(test_bench "$args")"
  exact=$(grep -c '^build: simulator' "$dir/build.log" 2>/dev/null)
  mkdir -p "$dir/build"
  cp -a "$MUTANT_RUN_BASE/sw" "$MUTANT_RUN_BASE/golden" "$dir/build/"
  (cd "$dir" && export BUILD=build && eval timeout --kill-after=30 "$MUTANT_RUN_LIMIT" \
    make --no-print-directory "$args") >"$dir/test.log" 2>&1
  status=$?
  rm -rf "$dir/build/sw" "$dir/build/golden"
  if [ "$status" -eq 0 ]; then
    printf 'pass\t%s passed\n' "$test"
    return
  fi
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    printf 'timeout\tno result within %ss\n' "$MUTANT_RUN_LIMIT"
    return
  fi

  # The simulator must end with its failure status, after the testbench started
  if [[ "$args" == run-* ]]; then
    tb_log=$dir/build/tb/${args%% *}.log
    tb_log=${tb_log/\/run-//}
    started=$(grep -c "^$top:" "$tb_log" 2>/dev/null)
    status=$(grep -m 1 -o 'simulator exit [0-9]*' "$dir/test.log" | grep -o '[0-9]*$')
  else
    [ "${exact:-0}" -gt 0 ] || started=$(grep -c -E "^\[?$top[]:]" "$dir/test.log")
    status=$(grep -m 1 -o '\] Error [0-9]*' "$dir/test.log" | grep -o '[0-9]*$')
  fi
  detail=$(grep -v "^make" "${tb_log:-$dir/test.log}" 2>/dev/null | grep -m 1 -iE "fail|error" |
    cut -c 1-160)
  if [ "${started:-0}" -gt 0 ] && [ "$status" = 1 ]; then
    printf 'fail\t%s\n' "${detail:-$test failed}"
  elif [ "${started:-0}" -eq 0 ]; then
    printf 'error\tno sign that the testbench started, see %s\n' "$dir/test.log"
  else
    printf 'error\tsimulator exit %s, see %s\n' "${status:-unknown}" "$dir/test.log"
  fi
}

# Proves the faulty module of copy $1 equal to the unchanged one: the copy's module is
# synthesized and its netlist checked against the RTL of an unchanged copy, under the targets of
# tools/tools.mk. A module is named as its file.
prove_equal() {
  local dir=$1 file=$2 top clean=$1.clean syn=$1/build/equivalence status
  top=$(basename "$file" .sv)
  copy_tree "$clean"
  (cd "$dir" && make --no-print-directory tools-synth TOP="$top" FILELIST=rtl/lk_ifu.f \
    SYN_DIR="$syn" SYNTH_THREADS=1) &&
    (cd "$clean" && make --no-print-directory tools-prove TOP="$top" FILELIST=rtl/lk_ifu.f \
      SYN_DIR="$syn")
  status=$?
  rm -rf "$clean"
  return "$status"
}

# A fault can flood the log with errors, so only the first 4 MB of each log is kept
trim_logs() {
  local log
  for log in $(find "$1" -name '*.log' -size +4M); do
    head -c 4000000 "$log" >"$log.head"
    echo "(log cut at 4 MB)" >>"$log.head"
    mv "$log.head" "$log"
  done
}

baseline_one() {
  local test=$1 dir=$MUTANT_RUN_OUT/baseline/$1
  copy_tree "$dir"
  if ! build_test "$dir" "$test" >"$dir/build.log" 2>&1; then
    printf 'error\tdoes not build without a fault, see %s\n' "$dir/build.log" \
      >"$MUTANT_RUN_OUT/baseline/$test.result"
    return
  fi
  run_test "$dir" "$test" >"$MUTANT_RUN_OUT/baseline/$test.result"
  trim_logs "$dir"
}

run_one() {
  local id=$1 dir=$MUTANT_RUN_OUT/$1
  local unit class file line operator old new test start used="" outcome detail
  IFS=$'\t' read -r _ unit class file line operator old new test \
    < <(awk -F '\t' -v id="$id" '$1 == id' "$MUTANT_RUN_TABLE")
  start=$(date +%s)
  report() {
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$test" "$1" \
      "$(($(date +%s) - start))" "${used:-$line}" "$2" >"$MUTANT_RUN_OUT/$id.result"
  }

  read -r outcome detail <"$MUTANT_RUN_OUT/baseline/$test.result"
  if [ "$outcome" != pass ]; then
    report error "$test does not pass without the fault: $detail"
    return
  fi

  # The old text at its line, or once elsewhere in the file if lines moved
  copy_tree "$dir"
  if [ ! -f "$dir/$file" ]; then
    report line_gone "file $file is gone"
    return
  fi
  used=$(OLD="$old" LINE="$line" awk '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] { if (NR == ENVIRON["LINE"] + 0) exact = NR; found[++count] = NR }
    END { if (exact) print exact; else if (count == 1) print found[1] }' "$dir/$file")
  if [ -z "$used" ]; then
    report line_gone "old text not at line $line nor once elsewhere in $file"
    return
  fi
  NEW="$new" LINE="$used" awk '
    NR == ENVIRON["LINE"] + 0 { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }' "$dir/$file" >"$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"

  if ! build_test "$dir" "$test" >"$dir/build.log" 2>&1; then
    report not_built "see $dir/build.log"
    return
  fi

  IFS=$'\t' read -r outcome detail < <(run_test "$dir" "$test")
  trim_logs "$dir"
  case "$outcome" in
    pass)
      if grep -q "^$id"$'\t' "$MUTANT_RUN_EQUIV"; then
        if prove_equal "$dir" "$file" >"$dir/equivalence.log" 2>&1; then
          report equivalent "survived, and the faulty module was proved equal to the unchanged one"
        else
          report survived "$detail, and the equivalence proof failed, see $dir/equivalence.log"
        fi
      else
        report survived "$detail"
      fi
      ;;
    fail) report killed "$detail" ;;
    *) report "$outcome" "$detail" ;;
  esac
}
export -f copy_tree test_args test_bench build_test run_test prove_equal trim_logs baseline_one \
  run_one
export MUTANT_RUN_TABLE=$table MUTANT_RUN_TESTS=$tests MUTANT_RUN_OUT=$out MUTANT_RUN_BASE=$base \
  MUTANT_RUN_LIMIT=$limit MUTANT_RUN_TREE=$tree MUTANT_RUN_EQUIV=$equivalents

start=$(date +%s)
rm -rf "$out/baseline"
mkdir -p "$out/baseline"
rm -f "$out"/[mt]*.result
echo "running $(echo $row_tests | wc -w) tests without faults, then $(echo $rows | wc -w) mutants"
printf '%s\n' $row_tests | xargs -P "$jobs" -I '{}' bash -c 'baseline_one {}'
printf '%s\n' $rows | xargs -P "$jobs" -I '{}' bash -c 'run_one {}'

# Report in table order
report=$out/report.tsv
printf 'id\tunit\tclass\ttest\tresult\tseconds\tline\tdetail\n' >"$report"
declare -A count=()
failed=()
for id in $rows; do
  if [ -f "$out/$id.result" ]; then
    IFS=$'\t' read -r _ unit class test result seconds used detail <"$out/$id.result"
  else
    unit=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$table")
    class="" test="" seconds=0 used="" result=error detail="no result written"
  fi
  if [ "$result" = survived ] && [ -n "${waived[$id]:-}" ]; then
    result=waived
    detail="${waived[$id]}"
  fi
  count[$result]=$((${count[$result]:-0} + 1))
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$test" "$result" "$seconds" \
    "$used" "$detail" >>"$report"
  printf '%-4s %-11s %-8s %-22s %-10s %4ss  %s\n' "$id" "$unit" "$class" "$test" "$result" \
    "$seconds" "$detail"
  case "$result" in killed | waived | equivalent) ;; *) failed+=("$id $result") ;; esac
done
for id in "${!waived[@]}"; do
  grep -q "^$id"$'\t' "$report" || echo "note: waiver of $id names no selected row"
done

echo "killed ${count[killed]:-0}, survived ${count[survived]:-0}, waived ${count[waived]:-0}," \
  "equivalent ${count[equivalent]:-0}," \
  "not built ${count[not_built]:-0}, line gone ${count[line_gone]:-0}," \
  "timeout ${count[timeout]:-0}, error ${count[error]:-0} in $(($(date +%s) - start))s; see $report"
if [ $((${count[not_built]:-0} + ${count[line_gone]:-0})) -gt 0 ]; then
  echo "a row that does not build or whose line is gone leaves the table; draw.sh --add replaces it"
fi
[ "${#failed[@]}" -eq 0 ]
