#!/usr/bin/env bash
# Run every SymbiYosys proof of dv/formal: run_formal.sh BUILD_DIR
set -u
cd "$(dirname "$0")/.."
build="$1"
mkdir -p "$build"
export build limit="${FORMAL_TIMEOUT:-900}"
proofs=$(basename -s .sby dv/formal/*.sby)

# The deepest tasks start first, because they run longest, and
# top_order_deep_cover runs to the time limit.
for name in $proofs; do
  echo "$(awk '$1 == "depth" {print $2}' "dv/formal/$name.sby") $name"
done | sort -k1,1nr | awk '{print $NF}' | xargs -P "${FORMAL_JOBS:-8}" -I{} \
  sh -c 'rm -rf "$build/$1" "$build/$1.rc"; timeout "$limit" sby "dv/formal/$1.sby" -d "$build/$1" >"$build/$1.log" 2>&1
    echo $? >"$build/$1.rc"' _ {}

# A proof passes only on the status PASS that sby writes. A bounded proof
# passes only at or past the depth that its file states it needs, in a
# "# required depth N" line. A cover task must state its depth, and sby
# writes PASS for it only when every cover statement was reached within that
# depth. One that reached no cover statement at all fails too.
passed=0
failed=0
known=0
for name in $proofs; do
  file="dv/formal/$name.sby"
  log="$build/$name.log"
  status=$(awk '{print $1; exit}' "$build/$name/status" 2>/dev/null)
  [ "$(cat "$build/$name.rc" 2>/dev/null)" = 124 ] && status="TIMEOUT"
  mode=$(awk '$1 == "mode" {print $2}' "$file")
  depth=$(awk '$1 == "depth" {print $2}' "$file")
  required=$(awk '$1 == "#" && $2 == "required" && $3 == "depth" {print $4}' "$file")
  skip=$(awk '$1 == "skip" {print $2}' "$file")
  reached=$(grep -o 'Reached cover statement in step [0-9]*' "$log" 2>/dev/null |
    awk '{print $NF}' | sort -n)
  covers=""
  if [ "$mode" = "cover" ]; then
    covers="; $(printf '%s\n' $reached | grep -c .) covers reached${reached:+, the last in step ${reached##*[!0-9]}}"
  fi
  if [ "$mode" = "bmc" ] && ! [ "${depth:-20}" -ge "${required:-none}" ] 2>/dev/null; then
    status="SHORT of the required depth ${required:-(none stated)}"
  elif [ "$mode" = "cover" ] && [ -z "$depth" ]; then
    status="cover task without a depth"
  elif [ "$mode" = "cover" ] && [ "$status" = "PASS" ] && [ -z "$reached" ]; then
    status="PASS with no cover statement reached"
  elif [ "$mode" != "prove" ] && [ "$mode" != "bmc" ] && [ "$mode" != "cover" ]; then
    status="mode ${mode:-none}"
  fi
  # A task with a "# known: REASON" line is a failure that the README's
  # known issues list. It counts as known only when the solver ran without a
  # tool error, stopped at the time limit or returned FAIL for unreached
  # covers alone, and reached every cover that a "# reaches: NAME..." line
  # names. It fails the run once it passes.
  reason=$(sed -n 's/^# known: //p' "$file")
  reaches=$(sed -n 's/^# reaches: //p' "$file")
  cause=""
  for cover in $reaches; do
    grep -q -E "Reached cover statement in step [0-9]+ at [^ ]+: ${cover}\$" "$log" ||
      cause+=", ${cover} not reached"
  done
  grep -q 'engine_[0-9]*: starting process' "$log" && ! grep -q ERROR "$log" || cause+=", tool error"
  if [ "$status" = FAIL ] && { ! grep -q 'summary: unreached cover statements:' "$log" ||
    grep -q 'Assert failed' "$log"; }; then
    cause+=", a property failed"
  elif [ "$status" != FAIL ] && [ "$status" != TIMEOUT ]; then
    cause+=", sby ${status:-ERROR}"
  fi
  verdict=PASS
  [ "$status" = "PASS" ] || verdict="FAIL (sby ${status:-ERROR}, log $log)"
  if [ -n "$reason" ] && [ "$verdict" = "PASS" ]; then
    verdict="FAIL (passes, remove its known mark and its line in the README)"
    failed=$((failed + 1))
  elif [ -n "$reason" ] && [ -n "$cause" ]; then
    verdict="FAIL (not the known failure${cause}, log $log)"
    failed=$((failed + 1))
  elif [ -n "$reason" ]; then
    verdict="KNOWN ${verdict} (${reason}${reaches:+, reached $reaches})"
    known=$((known + 1))
  elif [ "$verdict" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  echo "$verdict $name, mode $mode${depth:+, depth $depth}${skip:+, covers checked from step $skip}:" \
    "$(grep -o -E \
      'summary: (Elapsed clock time.*|engine_.* returned .*|successful proof.*)' "$log" |
      cut -c10- | paste -sd ';')$covers"
  if [ "$mode" = "cover" ] && [ "$status" != "PASS" ]; then
    awk '/summary: unreached cover statements:/ { listing = 1; print "  unreached:"; next }
      listing && /summary:   / { sub(/.*summary:   /, "    "); print; next }
      { listing = 0 }' "$log"
  fi
done
echo "${passed} passed, ${failed} failed, ${known} known"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
