#!/usr/bin/env bash
# Runs every test of a list, one make call each, in parallel, and summarizes in list order.
# List lines: NAME MAKE-ARGUMENTS...   (# starts a comment; a line "! MAKE-ARGUMENTS" is a
# preparation step run first, alone). A failing test named in dv/tests/known_failures.txt is
# reported but does not fail the run.
set -u
list=$1
known=dv/tests/known_failures.txt
out=${BUILD:-build}/test
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p "$out"
rm -f "$out"/*.result

run_one() {
  local name=$1 args=$2 out=$3 start status
  start=$(date +%s)
  if eval make --no-print-directory "$args" >"$out/$name.log" 2>&1; then status=PASS; else status=FAIL; fi
  echo "$status $(( $(date +%s) - start ))" >"$out/$name.result"
}
export -f run_one

# Preparation steps
while read -r mark args; do
  [ "$mark" = "!" ] || continue
  echo "preparing: make $args"
  eval make --no-print-directory -j "$jobs" "$args" >"$out/prepare.log" 2>&1 || { tail -n 20 "$out/prepare.log"; echo "preparation failed"; exit 1; }
done < "$list"

# Tests
grep -vE '^\s*(#|!|$)' "$list" | while read -r name args; do
  printf '%s\0%s\0%s\0' "$name" "$args" "$out"
done | xargs -0 -n 3 -P "$jobs" bash -c 'run_one "$0" "$1" "$2"'

pass=0
fail=0
known_fail=0
unexpected=()
fixed=()
while read -r name args; do
  case "$name" in ''|'#'*|'!') continue ;; esac
  if [ -f "$out/$name.result" ]; then read -r status seconds <"$out/$name.result"; else status=FAIL; seconds=0; fi
  note=""
  if [ "$status" = PASS ]; then
    pass=$((pass + 1))
    if grep -qx "$name" "$known" 2>/dev/null; then fixed+=("$name"); fi
  else
    fail=$((fail + 1))
    if grep -qx "$name" "$known" 2>/dev/null; then
      known_fail=$((known_fail + 1))
      note="(known issue)"
    else
      unexpected+=("$name")
    fi
  fi
  printf '%-28s %-4s %-14s %4ss  %s\n' "$name" "$status" "$note" "$seconds" "$out/$name.log"
done < "$list"

for name in "${fixed[@]}"; do
  echo "note: $name passes but is still listed in $known"
done
for name in "${unexpected[@]}"; do
  echo "unexpected failure: $name (last lines of its log follow)"
  tail -n 15 "$out/$name.log"
done
if [ "$known_fail" -gt 0 ]; then
  echo "$known_fail of the failures are known issues listed in $known and in the README"
fi
echo "$pass passed, $fail failed"
[ $((pass + fail)) -gt 0 ] || { echo "no test ran"; exit 1; }
[ "${#unexpected[@]}" -eq 0 ]
