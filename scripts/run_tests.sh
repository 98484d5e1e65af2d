#!/usr/bin/env bash
# Run every test of dv/tb/tests.list in parallel and print the closing count.
set -u
root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"
build="${BUILD:-build}"
jobs="${JOBS:-$(nproc)}"
mkdir -p "$build/results"
rm -f "$build/results/"*
list="$(grep -v -E '^\s*(#|$)' dv/tb/tests.list)"
if [ -z "$list" ]; then
  echo "run_tests: empty test list"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$list" | awk '{print $1}' | xargs -P "$jobs" -I{} sh -c \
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
echo "known failing tests: ${known}"
echo "${passed} passed, ${failed} failed"
[ "$failed" = "0" ]
