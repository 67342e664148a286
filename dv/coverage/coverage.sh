#!/usr/bin/env bash
# Line and branch coverage of the RTL over the simulation runs of a test list
set -u
list=$1
out=$2
cd "$(dirname "$0")/../.."

jobs=${COV_JOBS:-$(nproc)}
threshold=${COV_THRESHOLD:-90}
tb_top=${COV_TB_TOP:-tb_ifu}
tb_list=${COV_TB_LIST:-dv/tb.f}
exclusions=dv/coverage/exclusions.txt
cover_points=dv/coverage/cover_points.txt
known=dv/tests/known_failures.txt
units=(lk_bp_dir lk_bp_sel lk_btb lk_ras_ind lk_hist lk_ftq lk_itlb lk_icache lk_align lk_dec)
scope='^rtl/(units|common|top)/'
# Lint is another target's job, so warnings only go to the build logs. Light C++ optimization,
# because the build takes longer than all the runs together.
verilator_flags=(--binary --timing --assert --coverage-line --coverage-user --x-initial unique
  -Wno-fatal -j "$jobs" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")
start=$(date +%s)
failed=0

# With COV_REPORT_ONLY=1 the data and results of the last runs are counted again
report_only=${COV_REPORT_ONLY:-}
if [ -z "$report_only" ]; then
  rm -rf "$out/dat" "$out/logs"
fi
rm -rf "$out/report"
mkdir -p "$out/obj" "$out/dat" "$out/logs" "$out/report"

# Kernels, images and traces
while read -r mark args; do
  [ "$mark" = "!" ] && [ -z "$report_only" ] || continue
  echo "preparing: make $args"
  eval make --no-print-directory "$args" >"$out/logs/prepare.log" 2>&1 ||
    { tail -n 20 "$out/logs/prepare.log"; echo "coverage: FAIL preparation"; exit 1; }
done <"$list"

# Simulation runs of the list: unit testbenches and top-level runs
names=()
argsof=()
builds=()
while read -r name args; do
  case "$name" in '' | '#'* | '!') continue ;; esac
  if [[ "$args" =~ ^tools-sim ]]; then
    [[ "$args" =~ TOP=([^ ]+) ]] && top=${BASH_REMATCH[1]}
    [[ "$args" =~ FILELIST=([^ ]+) ]] && filelist=${BASH_REMATCH[1]}
    if [[ "$args" =~ -G ]]; then
      echo "coverage: FAIL $name sets parameters, which the coverage build does not take"
      failed=1
      continue
    fi
    builds+=("$top $filelist")
  elif [[ "$args" =~ ^run-top_ ]]; then
    builds+=("$tb_top $tb_list")
  else
    echo "not simulated: $name ($args)"
    continue
  fi
  names+=("$name")
  argsof+=("$args")
done <"$list"

if [ -z "$report_only" ]; then
  # One coverage build per testbench
  build_one() {
    local top=$1 filelist=$2 out=$3
    shift 3
    verilator "$@" --top-module "$top" -f "$filelist" --Mdir "$out/obj/$top" \
      >"$out/logs/build_$top.log" 2>&1
  }
  duplicate=$(printf '%s\n' "${builds[@]}" | sort -u | awk '{ print $1 }' | uniq -d)
  [ -z "$duplicate" ] || { echo "coverage: FAIL $duplicate is built from two file lists"; exit 1; }
  build_start=$(date +%s)
  pids=()
  tops=()
  while read -r top filelist; do
    flags=("${verilator_flags[@]}")
    # The cache testbench's array accesses are inlined into one very large function, which
    # takes the C++ compiler over ten minutes at -O1 and about one at -O0
    if [ "$top" = tb_lk_icache ]; then
      flags=("${flags[@]/OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1/OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0}")
    fi
    build_one "$top" "$filelist" "$out" "${flags[@]}" &
    pids+=($!)
    tops+=("$top")
  done < <(printf '%s\n' "${builds[@]}" | sort -u)
  for i in "${!pids[@]}"; do
    if ! wait "${pids[$i]}"; then
      echo "coverage: FAIL build of ${tops[$i]}, last lines of $out/logs/build_${tops[$i]}.log:"
      tail -n 20 "$out/logs/build_${tops[$i]}.log"
      exit 1
    fi
  done
  echo "built ${tops[*]} in $(($(date +%s) - build_start)) s"

  # Runs, each through its own make target with the simulator swapped for the coverage build
  sim_cmd='$(COV_DIR)/obj/$(TOP)/V$(TOP) $(filter +%,$(PARAMS)) +verilator+seed+$(SEED)'
  sim_cmd+=' $(if $(RANDOM_INIT_MODULE),+verilator+rand+reset+2)'
  sim_cmd+=' +verilator+coverage+file+$(COV_DIR)/dat/$(COV_RUN).dat'
  run_one() {
    local name=$1 args=$2 out=$3 sim_cmd=$4 begin status
    begin=$(date +%s)
    if eval make --no-print-directory "$args" \"SIM_CMD=\$sim_cmd\" COV_DIR="$out" COV_RUN="$name" \
      TB_OUT="$out/logs" >"$out/logs/$name.make.log" 2>&1; then status=PASS; else status=FAIL; fi
    echo "$status $(($(date +%s) - begin))" >"$out/logs/$name.result"
  }
  export -f run_one
  run_start=$(date +%s)
  for i in "${!names[@]}"; do
    printf '%s\0%s\0%s\0%s\0' "${names[$i]}" "${argsof[$i]}" "$out" "$sim_cmd"
  done | xargs -0 -n 4 -P "$jobs" bash -c 'run_one "$0" "$1" "$2" "$3"'
  echo "ran ${#names[@]} simulations in $(($(date +%s) - run_start)) s"
fi

# A known failure counts with whatever data it wrote, any other failure fails the target
for name in "${names[@]}"; do
  read -r status seconds <"$out/logs/$name.result" 2>/dev/null || status=FAIL
  if [ "$status" = PASS ]; then
    [ -f "$out/dat/$name.dat" ] || { echo "coverage: FAIL run $name wrote no coverage data"; failed=1; }
  elif grep -qx "$name" "$known" 2>/dev/null; then
    echo "run $name: FAIL (known issue), $([ -f "$out/dat/$name.dat" ] && echo "its data is merged" || echo "no data")"
  else
    echo "coverage: FAIL run $name, see $out/logs/$name.make.log"
    tail -n 5 "$out/logs/$name.make.log"
    failed=1
  fi
done

# Merge over runs, then over instances and parameter sets of each module
shopt -s nullglob
dats=("$out"/dat/*.dat)
[ "${#dats[@]}" -gt 0 ] || { echo "coverage: FAIL no coverage data"; exit 1; }
verilator_coverage --write "$out/report/all.dat" "${dats[@]}" >/dev/null ||
  { echo "coverage: FAIL merge"; exit 1; }
awk -v scope="$scope" '
  !/^C / { print; next }
  {
    key = $0
    sub(/^C \047/, "", key)
    sub(/\047 [0-9]+$/, "", key)
    count = $NF
    n = split(key, field, "\001")
    file = ""
    rekeyed = ""
    for (i = 1; i <= n; i++) {
      if (field[i] == "") continue
      split(field[i], pair, "\002")
      if (pair[1] == "f") file = pair[2]
      if (pair[1] == "h") continue
      if (pair[1] == "page") sub(/__.*$/, "", field[i])
      rekeyed = rekeyed "\001" field[i]
    }
    if (file ~ scope) printf "C \047%s\047 %s\n", rekeyed, count
  }' "$out/report/all.dat" >"$out/report/rtl_points.dat"
verilator_coverage --write "$out/report/rtl.dat" "$out/report/rtl_points.dat" >/dev/null ||
  { echo "coverage: FAIL merge over instances"; exit 1; }

# Exclusions: FILE LINE[-LINE] KIND REASON, where KIND is line, branch, any or TYPE/ARM
: >"$out/report/excluded.txt"
cp "$out/report/rtl.dat" "$out/report/kept.dat"
while read -r file lines kind reason; do
  case "$file" in '' | '#'*) continue ;; esac
  first=${lines%-*}
  last=${lines#*-}
  if [ -z "$reason" ] || ! [[ "$first$last" =~ ^[0-9]+$ ]] ||
    ! [[ "$kind" =~ ^(any|(line|branch)(/[a-z_]+)?)$ ]]; then
    echo "coverage: FAIL exclusion not understood: $file $lines $kind $reason"
    failed=1
    continue
  fi
  awk -v file="$file" -v first="$first" -v last="$last" -v kind="$kind" \
    -v drop="$out/report/dropped.dat" '
    /^C / {
      f = $0; sub(/.*\001f\002/, "", f); sub(/\001.*/, "", f)
      l = $0; sub(/.*\001l\002/, "", l); sub(/\001.*/, "", l)
      t = $0; sub(/.*\001t\002/, "", t); sub(/\001.*/, "", t)
      o = $0; sub(/.*\001o\002/, "", o); sub(/[\001\047].*/, "", o)
      if (f == file && l + 0 >= first + 0 && l + 0 <= last + 0 &&
          (kind == "any" || t == kind || t "/" o == kind)) {
        print >drop
        next
      }
    }
    { print }' "$out/report/kept.dat" >"$out/report/kept.tmp"
  mv "$out/report/kept.tmp" "$out/report/kept.dat"
  points=0
  hit=0
  if [ -f "$out/report/dropped.dat" ]; then
    points=$(wc -l <"$out/report/dropped.dat")
    hit=$(awk '$NF > 0' "$out/report/dropped.dat" | wc -l)
    rm -f "$out/report/dropped.dat"
  fi
  printf '%-30s %-8s %-17s %3d points (%d hit)\n' "$file" "$lines" "$kind" "$points" "$hit" \
    >>"$out/report/excluded.txt"
  if [ "$points" -eq 0 ]; then
    echo "coverage: FAIL exclusion $file $lines $kind matches no point"
    failed=1
  fi
  # Every reason says the code never runs, so a hit disproves it
  if [ "$hit" -ne 0 ]; then
    echo "coverage: FAIL exclusion $file $lines $kind removes $hit points that were hit"
    failed=1
  fi
done <"$exclusions"

# Per unit and total, counted by verilator_coverage
unit_of() {
  local file=$1 unit
  case "$file" in
  rtl/common/*) echo common ;;
  rtl/top/*) echo top ;;
  *)
    for unit in "${units[@]}"; do
      [[ "$(basename "$file" .sv)" =~ ^$unit(_|$) ]] && { echo "$unit"; return; }
    done
    basename "$file" .sv
    ;;
  esac
}
summary() {
  verilator_coverage "$1" 2>&1 | awk -v type="$2" '
    $1 == type && $2 == ":" { gsub(/[()\/]/, " "); print $4, $5; found = 1 }
    END { if (!found) exit 1 }'
}
percent() {
  if [ "$2" -eq 0 ]; then echo "-"; else awk -v a="$1" -v b="$2" 'BEGIN { printf "%.1f%%", 100 * a / b }'; fi
}

declare -A unit_files
for file in $(sed -n 's/.*\x01f\x02\([^\x01]*\).*/\1/p' "$out/report/kept.dat" | sort -u) \
  rtl/units/*.sv rtl/common/*.sv rtl/top/*.sv; do
  unit=$(unit_of "$file")
  [[ " ${unit_files[$unit]:-} " == *" $file "* ]] || unit_files[$unit]="${unit_files[$unit]:-} $file"
done

printf '\n%-12s %18s %18s\n' unit line branch
for unit in "${units[@]}" common top $(printf '%s\n' "${!unit_files[@]}" | sort); do
  [ -n "${unit_files[$unit]:-}" ] || continue
  [ -f "$out/report/unit_$unit.dat" ] && continue
  head -n 1 "$out/report/kept.dat" >"$out/report/unit_$unit.dat"
  for file in ${unit_files[$unit]}; do
    grep -F "$(printf '\001f\002%s\001' "$file")" "$out/report/kept.dat" >>"$out/report/unit_$unit.dat"
  done
  # The top level holds only instances and continuous assignments, which give no point
  if ! grep -q '^C ' "$out/report/unit_$unit.dat"; then
    if [ "$unit" = top ]; then
      printf '%-12s no line or branch points in%s\n' "$unit" "${unit_files[$unit]}"
    else
      echo "coverage: FAIL no points of $unit (${unit_files[$unit]# }) in any run"
      failed=1
    fi
    continue
  fi
  read -r line_hit line_all < <(summary "$out/report/unit_$unit.dat" line) ||
    { echo "coverage: FAIL no line summary for $unit"; failed=1; continue; }
  read -r branch_hit branch_all < <(summary "$out/report/unit_$unit.dat" branch) ||
    { echo "coverage: FAIL no branch summary for $unit"; failed=1; continue; }
  printf '%-12s %7s %10s %7s %10s\n' "$unit" "$(percent "$line_hit" "$line_all")" \
    "($line_hit/$line_all)" "$(percent "$branch_hit" "$branch_all")" "($branch_hit/$branch_all)"
done

read -r line_hit line_all < <(summary "$out/report/kept.dat" line) || line_all=0
read -r branch_hit branch_all < <(summary "$out/report/kept.dat" branch) || branch_all=0
printf '%-12s %7s %10s %7s %10s\n' total "$(percent "$line_hit" "$line_all")" \
  "($line_hit/$line_all)" "$(percent "$branch_hit" "$branch_all")" "($branch_hit/$branch_all)"
excluded=$(awk '{ sum += $4 } END { print sum + 0 }' "$out/report/excluded.txt")
echo "excluded: $excluded points, for the reasons in $exclusions"
cat "$out/report/excluded.txt"

# Points never hit, and sources annotated with counts
awk '/^C / && $NF == 0 { sub(/\047 [0-9]+$/, "\001"); print }' "$out/report/kept.dat" |
  sed 's/.*\x01f\x02\([^\x01]*\)\x01l\x02\([0-9]*\)\x01.*\x01t\x02\([a-z]*\)\x01.*\x01o\x02\([^\x01]*\).*/\1:\2 \3 \4/' |
  sort -t: -k1,1 -k2,2n -u >"$out/report/missed.txt"
rm -rf "$out/report/annotated"
verilator_coverage --annotate "$out/report/annotated" --annotate-min 1 "$out/report/kept.dat" >/dev/null
echo "missed points: $out/report/missed.txt, annotated sources: $out/report/annotated"

# Cover points of the test plan: COUNTER TEST, counted from the run's COVER line
if [ ! -s "$cover_points" ]; then
  echo "coverage: FAIL no cover points in $cover_points"
  failed=1
fi
while read -r point test; do
  case "$point" in '' | '#'*) continue ;; esac
  value=$(grep -h '^tb_ifu: COVER ' "$out/logs/$test.log" 2>/dev/null |
    awk -v point="$point" '{ for (i = 4; i < NF; i++) if ($i == point) print $(i + 1) }' | tail -n 1)
  if [ -z "$value" ]; then
    echo "cover point $point in $test: FAIL no COVER line"
    failed=1
  elif [ "$value" -gt 0 ]; then
    echo "cover point $point in $test: $value"
  else
    echo "cover point $point in $test: FAIL not hit"
    failed=1
  fi
done <"$cover_points"

# Verdict against the target
verdict() {
  awk -v hit="$2" -v all="$3" -v target="$threshold" -v what="$1" 'BEGIN {
    if (all == 0) { print "coverage: FAIL " what ": no points"; exit 1 }
    value = 100 * hit / all
    printf "coverage: %s %s %.1f%% against %d%%\n", (value >= target ? "PASS" : "FAIL"), what, value, target
    exit value < target }'
}
verdict line "${line_hit:-0}" "${line_all:-0}" || failed=1
verdict branch "${branch_hit:-0}" "${branch_all:-0}" || failed=1
echo "coverage took $(($(date +%s) - start)) s"
[ "$failed" -eq 0 ] && echo "coverage: PASS" || echo "coverage: FAIL"
exit "$failed"
