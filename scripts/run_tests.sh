#!/usr/bin/env bash
# Run the tests of dv/tb/tests.list, or the named ones, and print the closing count.
set -u
root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"
build="${BUILD:-build}"
cores="${CORES:-$(nproc)}"
threads="${THREADS:-2}"
[ "$threads" -le "$cores" ] || threads="$cores"
jobs="${JOBS:-$((cores / threads))}"
# jobs times build threads stays within the cores
[ $((jobs * threads)) -le "$cores" ] || jobs=$((cores / threads))
[ "$jobs" -ge 1 ] || jobs=1
mkdir -p "$build/results"

list="$(grep -v -E '^\s*(#|$)' dv/tb/tests.list)"
if [ $# -gt 0 ]; then
  for name in "$@"; do
    if ! echo "$list" | awk '{print $1}' | grep -q -x -F "$name"; then
      echo "run_tests: ${name} is not in dv/tb/tests.list"
      echo "0 passed, 1 failed"
      exit 1
    fi
  done
  list="$(echo "$list" | awk -v names="$*" 'BEGIN {split(names, n, " "); for (i in n) want[n[i]] = 1} $1 in want')"
fi
if [ -z "$list" ]; then
  echo "run_tests: empty test list"
  echo "0 passed, 1 failed"
  exit 1
fi

# LONGEST FIRST
# The last recorded build and run seconds order the tests. A test without
# them keeps its place in tests.list, which lists the long tests first.
order=""
position=0
while read -r name mark; do
  position=$((position + 1))
  weight=$((100000 - position))
  if [ -f "$build/tb_${name}/times" ]; then
    weight=$(awk '{print $2 + $4}' "$build/tb_${name}/times")
  fi
  order+="${weight} ${name}"$'\n'
  rm -f "$build/results/${name}.log" "$build/results/${name}.rc"
done <<< "$list"
echo "run_tests: ${jobs} jobs of ${threads} build threads"
printf '%s' "$order" | sort -s -k1,1nr | awk '{print $2}' | \
  THREADS="$threads" xargs -P "$jobs" -I{} sh -c \
  "scripts/run_test.sh {} '$build' > '$build/results/{}.log' 2>&1; echo \$? > '$build/results/{}.rc'"

passed=0
failed=0
known=0
while read -r name mark; do
  [ -z "$name" ] && continue
  cat "$build/results/$name.log"
  rc="$(cat "$build/results/$name.rc" 2>/dev/null || echo 1)"
  if [ "$rc" = "0" ]; then
    passed=$((passed + 1))
  elif [ "${mark:-}" = "known" ]; then
    known=$((known + 1))
    echo "KNOWN ISSUE ${name} fails, listed in the README"
  else
    failed=$((failed + 1))
  fi
done <<< "$list"
while read -r name mark; do
  [ -f "$build/tb_${name}/times" ] && awk -v n="$name" '{printf "time %-16s build %5d s  run %5d s\n", n, $2, $4}' "$build/tb_${name}/times"
done <<< "$list"
echo "known failing tests: ${known}"
echo "${passed} passed, ${failed} failed"
[ "$failed" = "0" ]
