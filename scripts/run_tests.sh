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
# a build takes its threads and a run one core, within jobs times threads cores
[ $((jobs * threads)) -le "$cores" ] || jobs=$((cores / threads))
[ "$jobs" -ge 1 ] || jobs=1
budget=$((jobs * threads))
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

# BUILDS
# Tests with the same file list share one build. A command line test has
# none, and a test without a file list fails in its run.
declare -A target_of run_weight build_weight build_state
position=0
while read -r name mark; do
  position=$((position + 1))
  rm -f "$build/results/${name}.log" "$build/results/${name}.rc"
  file="$(STEP=list scripts/run_test.sh "$name" "$build" | tail -n 1)"
  target=""
  [ "${file##*.}" = "f" ] && target="$(basename "$file" .f)"
  target_of[$name]="$target"
  # LONGEST FIRST
  # The last recorded seconds order the work. A test without them keeps
  # its place in tests.list, which lists the long tests first.
  weight=$((100000 - position))
  [ -f "$build/tb_${name}/run.seconds" ] && weight="$(cat "$build/tb_${name}/run.seconds")"
  run_weight[$name]="$weight"
  if [ -n "$target" ]; then
    seconds=0
    [ -f "$build/${target}/built" ] && seconds="$(cat "$build/${target}/built")"
    # a build goes by its own seconds and its longest run
    if [ -z "${build_weight[$target]:-}" ] || [ $((seconds + weight)) -gt "${build_weight[$target]}" ]; then
      build_weight[$target]=$((seconds + weight))
    fi
    build_state[$target]="waiting"
  fi
done <<< "$list"

tasks="$(
  for target in "${!build_weight[@]}"; do echo "${build_weight[$target]} build ${target}"; done
  while read -r name mark; do echo "${run_weight[$name]} run ${name}"; done <<< "$list"
)"
tasks="$(printf '%s\n' "$tasks" | sort -s -k1,1nr | awk '{print $2, $3}')"

# VECTORS
# VECTORS_COMMAND, when given, makes the vector files as the first task,
# beside the builds, on as many cores as a build. No run starts before it
# ends, and none starts if it fails.
vectors_command="${VECTORS_COMMAND:-}"
vectors_state="done"
if [ -n "$vectors_command" ]; then
  vectors_state="waiting"
  rm -f "$build/results/vectors.log"
  tasks="vectors make"$'\n'"${tasks}"
fi
echo "run_tests: ${#build_weight[@]} builds of ${threads} threads and $(echo "$list" | wc -l) runs of one thread, on ${budget} cores"

# SCHEDULE
# The heaviest task that may start does, as long as its cores are free. A
# run may start once its build has ended, whether or not the build passed.
declare -A running_task
used=0
wall_start=$SECONDS
start_task() {
  local kind="$1" item="$2"
  if [ "$kind" = "vectors" ]; then
    bash -c "$vectors_command" >"$build/results/vectors.log" 2>&1 &
    used=$((used + threads))
    vectors_state="running"
    vectors_start=$SECONDS
  elif [ "$kind" = "build" ]; then
    local first
    first="$(awk -v t="$item" '$2 == t {print $1; exit}' <<< "$pairs")"
    STEP=build THREADS="$threads" scripts/run_test.sh "$first" "$build" >/dev/null 2>&1 &
    used=$((used + threads))
    build_state[$item]="running"
  else
    (STEP=run scripts/run_test.sh "$item" "$build" >"$build/results/${item}.log" 2>&1
      echo $? >"$build/results/${item}.rc") &
    used=$((used + 1))
  fi
  running_task[$!]="$kind $item"
}
pairs="$(while read -r name mark; do echo "$name ${target_of[$name]}"; done <<< "$list")"
while [ -n "$tasks" ] || [ "${#running_task[@]}" -gt 0 ]; do
  left=""
  while read -r kind item; do
    [ -z "$kind" ] && continue
    cost=1
    [ "$kind" = "run" ] || cost="$threads"
    target="${target_of[$item]:-}"
    if [ "$kind" = "run" ] && [ "$vectors_state" = "failed" ]; then
      echo "RESULT ${item} FAIL (no vectors)" >"$build/results/${item}.log"
      echo 1 >"$build/results/${item}.rc"
    elif { [ "$kind" = "run" ] && [ "$vectors_state" != "done" ]; } ||
        { [ "$kind" = "run" ] && [ -n "$target" ] && [ "${build_state[$target]}" != "done" ]; } ||
        [ $((used + cost)) -gt "$budget" ]; then
      left+="${kind} ${item}"$'\n'
    else
      start_task "$kind" "$item"
    fi
  done <<< "$tasks"
  tasks="$left"
  [ "${#running_task[@]}" -gt 0 ] || break
  status=0
  wait -n -p finished || status=$?
  read -r kind item <<< "${running_task[$finished]}"
  unset "running_task[$finished]"
  if [ "$kind" = "vectors" ]; then
    used=$((used - threads))
    vectors_state="done"
    [ "$status" = "0" ] || vectors_state="failed"
    vectors_seconds=$((SECONDS - vectors_start))
  elif [ "$kind" = "build" ]; then
    used=$((used - threads))
    build_state[$item]="done"
  else
    used=$((used - 1))
  fi
done
wall=$((SECONDS - wall_start))

passed=0
failed=0
known=0
if [ -n "$vectors_command" ]; then
  cat "$build/results/vectors.log"
  if [ "$vectors_state" != "done" ]; then
    echo "RESULT vectors FAIL (${vectors_command})"
    failed=$((failed + 1))
  fi
fi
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
[ -n "$vectors_command" ] && printf 'time vectors %22d s\n' "${vectors_seconds:-0}"
for target in "${!build_weight[@]}"; do
  [ -f "$build/${target}/built" ] && printf 'time build %-18s %5d s\n' "$target" "$(cat "$build/${target}/built")"
done | sort -k4,4nr
while read -r name mark; do
  [ -f "$build/tb_${name}/run.seconds" ] && printf 'time run   %-18s %5d s\n' "$name" "$(cat "$build/tb_${name}/run.seconds")"
done <<< "$list"
echo "run_tests: ${wall} s from the first task to the last run"
echo "known failing tests: ${known}"
echo "${passed} passed, ${failed} failed"
[ "$failed" = "0" ]
