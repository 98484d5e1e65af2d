#!/usr/bin/env bash
# Build and run one self-checking testbench: run_test.sh NAME [BUILD_DIR] [SEED]
set -u
name="$1"
build="${2:-build}/tb_${name}"
seed="${3:-1}"
threads="${THREADS:-$(nproc)}"
coverage="${COVERAGE:-1}"
root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"
mkdir -p "$build"
rm -f "$build/coverage.dat" "$build/times"

# A test given as a command line instead of a testbench
if [ -f "dv/tb/tb_${name}.cmd" ]; then
  start=$SECONDS
  bash "dv/tb/tb_${name}.cmd" >"$build/run.log" 2>&1
  rc=$?
  echo "build 0 run $((SECONDS - start))" >"$build/times"
  last="$(grep -v -E '^\s*$' "$build/run.log" | tail -n 1)"
  if [ $rc -eq 0 ] && echo "$last" | grep -q -E '^[1-9][0-9]* passed, 0 failed$'; then
    echo "RESULT ${name} PASS (${last})"
    exit 0
  fi
  tail -n 20 "$build/run.log"
  echo "RESULT ${name} FAIL (exit ${rc})"
  exit 1
fi

args=""
if [ -f "dv/tb/tb_${name}.args" ]; then
  args="$(tr '\n' ' ' < "dv/tb/tb_${name}.args")"
fi

# Line, branch and cover point counters, read by scripts/coverage.py
cover_build=()
cover_run=()
if [ "$coverage" = "1" ]; then
  cover_build=(--coverage-line --coverage-user)
  cover_run=(+verilator+coverage+file+"$build/coverage.dat")
fi

start=$SECONDS
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -j "$threads" -O2 --x-assign unique --x-initial unique "${cover_build[@]}" \
    -f "dv/tb/tb_${name}.f" --top-module "tb_${name}" -Mdir "$build/obj" \
    >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "RESULT ${name} FAIL (build)"
  exit 1
fi
built=$SECONDS
# shellcheck disable=SC2086
"$build/obj/Vtb_${name}" +verilator+rand+reset+2 +verilator+seed+"$seed" "${cover_run[@]}" $args \
  >"$build/run.log" 2>&1
rc=$?
echo "build $((built - start)) run $((SECONDS - built))" >"$build/times"
grep -E "^(MEASURED|KNOWN)" "$build/run.log"
if [ $rc -eq 0 ] && [ "$(grep -v -E '^(- |\s*$)' "$build/run.log" | tail -n 1)" = "TEST PASSED" ]; then
  echo "RESULT ${name} PASS"
  exit 0
fi
tail -n 20 "$build/run.log"
echo "RESULT ${name} FAIL (exit ${rc})"
exit 1
