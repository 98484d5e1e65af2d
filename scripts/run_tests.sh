#!/usr/bin/env bash
# Run the tests of dv/tb/tests.list, or the named ones, and print the closing count.
set -u
cd "$(dirname "$0")/.."
build="${BUILD:-build}"
results="${build}/results"
mkdir -p "$results"

list="$(grep -v -E '^\s*(#|$)' dv/tb/tests.list)"
for name in "$@"; do
  if ! awk '{print $1}' <<<"$list" | grep -q -x -F "$name"; then
    echo "run_tests: ${name} is not in dv/tb/tests.list"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
[ $# -gt 0 ] && list="$(awk -v names=" $* " 'index(names, " " $1 " ")' <<<"$list")"
if [ -z "$list" ]; then
  echo "run_tests: empty test list"
  echo "0 passed, 1 failed"
  exit 1
fi

# SCHEDULE
# GNU make runs the vectors, the builds and the runs on CORES cores. A run
# waits for the vectors and its build, and tests with one file list share a
# build. The work starts longest first, by the seconds recorded last time,
# or by the order of tests.list, which lists the long tests first.
declare -A weight
rules=""
builds=""
position=0
while read -r name mark; do
  position=$((position + 1))
  rm -f "${results}/${name}.rc" "${build}/tb_${name}/run.log"
  file="$(STEP=list scripts/run_test.sh "$name" "$build" | tail -n 1)"
  target="$(basename "$file" .f)"
  seconds="$(cat "${build}/tb_${name}/run.seconds" 2>/dev/null || echo $((100000 - position)))"
  weight[run_${name}]="$seconds"
  rules+="run_${name}: vectors"
  if [ "${file##*.}" = "f" ]; then
    rules+=" build_${target}"
    [ -z "${weight[build_${target}]:-}" ] &&
      builds+="build_${target}: ; +@STEP=build scripts/run_test.sh ${name} ${build} || true"$'\n'
    built="$(cat "${build}/${target}/built" 2>/dev/null || echo 0)"
    [ $((built + seconds)) -gt "${weight[build_${target}]:-0}" ] &&
      weight[build_${target}]=$((built + seconds))
  fi
  rules+=$'\n\t'"@STEP=run scripts/run_test.sh ${name} ${build}; echo \$\$? >${results}/${name}.rc"$'\n'
done <<<"$list"
order="$(for task in "${!weight[@]}"; do echo "${weight[$task]} ${task}"; done | sort -k1,1nr | awk '{print $2}')"
rm -f "${results}/vectors.done"
{
  echo "all: vectors" $order
  echo "vectors: ; +@bash -c \"\$\${VECTORS_COMMAND:-true}\" && touch ${results}/vectors.done"
  echo "$builds$rules"
} >"${results}/tests.mk"
make -f "${results}/tests.mk" -j "${CORES:-$(nproc)}" -k -O --no-print-directory

# COUNT
# A test marked known counts as known only when its log shows a failing
# check, an assertion or the watchdog, as a kill of scripts/mutants.py does,
# or a failing assertion of the model's own tests. A build error, a crash or
# a time-out fails it.
kill='^TEST FAILED|[Aa]ssertion (\S+ )?failed|watchdog|^FAIL test_\w+ AssertionError'
passed=0
failed=0
known=0
if [ ! -f "${results}/vectors.done" ]; then
  echo "RESULT vectors FAIL (${VECTORS_COMMAND:-})"
  failed=1
fi
while read -r name mark; do
  rc="$(cat "${results}/${name}.rc" 2>/dev/null)" || echo "RESULT ${name} FAIL (not run)"
  if [ "$rc" = "0" ] && [ "${mark:-}" = "known" ]; then
    failed=$((failed + 1))
    echo "KNOWN ISSUE ${name} passes, remove its known mark and its line in the README"
  elif [ "$rc" = "0" ]; then
    passed=$((passed + 1))
  elif [ "${mark:-}" = "known" ] && grep -q -E "$kill" "${build}/tb_${name}/run.log" 2>/dev/null &&
    [ "$(cat "${build}/tb_${name}/run.seconds" 2>/dev/null)" -lt "${TEST_TIMEOUT:-3600}" ]; then
    known=$((known + 1))
    echo "KNOWN ISSUE ${name} fails, listed in the README"
  else
    failed=$((failed + 1))
    [ "${mark:-}" = "known" ] && echo "KNOWN ISSUE ${name} fails without a failing check, see its log"
  fi
done <<<"$list"
echo "known failing tests: ${known}"
echo "${passed} passed, ${failed} failed"
[ "$failed" = "0" ] && [ "$passed" -gt 0 ]
