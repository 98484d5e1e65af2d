#!/usr/bin/env bash
# Build and run one self-checking testbench: run_test.sh NAME [BUILD_DIR] [SEED]
set -u
name="$1"
build="${2:-build}/tb_${name}"
seed="${3:-1}"
root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"
mkdir -p "$build"

# A test given as a command line instead of a testbench
if [ -f "dv/tb/tb_${name}.cmd" ]; then
  bash "dv/tb/tb_${name}.cmd" >"$build/run.log" 2>&1
  rc=$?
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
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -j "$(nproc)" -O2 --x-assign unique --x-initial unique \
    -f "dv/tb/tb_${name}.f" --top-module "tb_${name}" -Mdir "$build/obj" \
    >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "RESULT ${name} FAIL (build)"
  exit 1
fi
# shellcheck disable=SC2086
"$build/obj/Vtb_${name}" +verilator+rand+reset+2 +verilator+seed+"$seed" $args \
  >"$build/run.log" 2>&1
rc=$?
grep -E "^(MEASURED|KNOWN)" "$build/run.log"
if [ $rc -eq 0 ] && [ "$(grep -v -E '^(- |\s*$)' "$build/run.log" | tail -n 1)" = "TEST PASSED" ]; then
  echo "RESULT ${name} PASS"
  exit 0
fi
tail -n 20 "$build/run.log"
echo "RESULT ${name} FAIL (exit ${rc})"
exit 1
