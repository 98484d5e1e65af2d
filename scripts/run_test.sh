#!/usr/bin/env bash
# Build and run one self-checking testbench: run_test.sh NAME [BUILD_DIR] [SEED]
# STEP=build or STEP=run does one half only, STEP=list prints the test's file list.
set -u
name="$1"
build_root="${2:-build}"
seed="${3:-1}"
step="${STEP:-all}"
threads="${THREADS:-$(nproc)}"
coverage="${COVERAGE:-1}"
root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"

# FILE LIST
# A test has a file list of its own, or it is one program of a shared
# top-level build, whose list in dv/tb/top/ names the program's file.
program=()
if [ -f "dv/tb/tb_${name}.cmd" ]; then
  list="dv/tb/tb_${name}.cmd"
elif [ -f "dv/tb/tb_${name}.f" ]; then
  list="dv/tb/tb_${name}.f"
else
  list="$(grep -l -x -F "dv/tb/tb_${name}.sv" dv/tb/top/*.f)"
  if [ "$(echo "$list" | grep -c .)" != "1" ]; then
    echo "run_test: not one file list builds ${name}: ${list:-none}"
    echo "RESULT ${name} FAIL (build)"
    exit 1
  fi
  program=(+test="$name")
fi
if [ "$step" = "list" ]; then
  echo "$list"
  exit 0
fi
top="$(basename "$list" .f)"
target="${build_root}/${top}"
work="${build_root}/tb_${name}"
mkdir -p "$work"

# A test given as a command line instead of a testbench
if [ "${list##*.}" = "cmd" ]; then
  [ "$step" = "build" ] && exit 0
  rm -f "$work/run.seconds"
  start=$SECONDS
  bash "$list" >"$work/run.log" 2>&1
  rc=$?
  echo "$((SECONDS - start))" >"$work/run.seconds"
  last="$(grep -v -E '^\s*$' "$work/run.log" | tail -n 1)"
  if [ $rc -eq 0 ] && echo "$last" | grep -q -E '^[1-9][0-9]* passed, 0 failed$'; then
    echo "RESULT ${name} PASS (${last})"
    exit 0
  fi
  tail -n 20 "$work/run.log"
  echo "RESULT ${name} FAIL (exit ${rc})"
  exit 1
fi

# BUILD
# Line, branch and cover point counters, read by scripts/coverage.py
cover_build=()
cover_run=()
if [ "$coverage" = "1" ]; then
  cover_build=(--coverage-line --coverage-user)
  cover_run=(+verilator+coverage+file+"$work/coverage.dat")
fi

# The file built holds the build's seconds and exists only after a
# successful build, so a run never takes an older binary. An elaboration
# check of the RTL ($error) stops the build.
if [ "$step" != "run" ]; then
  mkdir -p "$target"
  rm -f "$target/built"
  start=$SECONDS
  # Functions are split at 2,000 statements, because the compiler is far
  # slower on the top-level builds' functions of up to 20,000 lines.
  if ! verilator --binary --timing --assert -Wno-fatal -Werror-USERERROR -Wno-lint -Wno-style \
      -j "$threads" -O2 --x-assign unique --x-initial unique "${cover_build[@]}" \
      --output-split-cfuncs 2000 \
      -f "$list" --top-module "$top" -Mdir "$target/obj" \
      >"$target/build.log" 2>&1; then
    tail -n 30 "$target/build.log"
    echo "RESULT ${name} FAIL (build)"
    exit 1
  fi
  echo "$((SECONDS - start))" >"$target/built"
  [ "$step" = "build" ] && exit 0
fi
if [ ! -f "$target/built" ]; then
  [ -f "$target/build.log" ] && tail -n 30 "$target/build.log"
  echo "RESULT ${name} FAIL (build)"
  exit 1
fi

# RUN
args=""
if [ -f "dv/tb/tb_${name}.args" ]; then
  args="$(tr '\n' ' ' < "dv/tb/tb_${name}.args")"
fi
rm -f "$work/coverage.dat" "$work/run.seconds"
start=$SECONDS
# shellcheck disable=SC2086
"$target/obj/V${top}" +verilator+rand+reset+2 +verilator+seed+"$seed" "${program[@]}" \
  "${cover_run[@]}" $args >"$work/run.log" 2>&1
rc=$?
echo "$((SECONDS - start))" >"$work/run.seconds"
grep -E "^(MEASURED|KNOWN)" "$work/run.log"
if [ $rc -eq 0 ] && [ "$(grep -v -E '^(- |\s*$)' "$work/run.log" | tail -n 1)" = "TEST PASSED" ]; then
  echo "RESULT ${name} PASS"
  exit 0
fi
tail -n 20 "$work/run.log"
echo "RESULT ${name} FAIL (exit ${rc})"
exit 1
