#!/usr/bin/env bash
# Runs every test of a list, one make call each, and summarizes.
# List lines: NAME MAKE-ARGUMENTS...   (# starts a comment)
# A failing test named in dv/tests/known_failures.txt is reported but does not fail the run.
set -u
list=$1
known=dv/tests/known_failures.txt
out=${BUILD:-build}/test
mkdir -p "$out"

pass=0
fail=0
known_fail=0
unexpected=()
fixed=()

while read -r name args; do
  case "$name" in ''|'#'*) continue ;; esac
  log="$out/$name.log"
  start=$(date +%s)
  if eval make --no-print-directory "$args" >"$log" 2>&1; then
    status=PASS
    pass=$((pass + 1))
    if grep -qx "$name" "$known" 2>/dev/null; then fixed+=("$name"); fi
  else
    status=FAIL
    fail=$((fail + 1))
    if grep -qx "$name" "$known" 2>/dev/null; then
      known_fail=$((known_fail + 1))
      status="FAIL (known issue)"
    else
      unexpected+=("$name")
    fi
  fi
  printf '%-32s %-20s %4ss  %s\n' "$name" "$status" "$(( $(date +%s) - start ))" "$log"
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
