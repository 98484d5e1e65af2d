#!/usr/bin/env bash
# Run every SymbiYosys proof in dv/formal: run_formal.sh [BUILD_DIR]
set -u
root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"
build="${1:-build/formal}"
jobs="${FORMAL_JOBS:-8}"
limit="${FORMAL_TIMEOUT:-900}"
export TMPDIR="${TMPDIR:-/tmp}"
mkdir -p "$build"
build="$(cd "$build" && pwd)"

if ! command -v sby >/dev/null; then
  echo "run_formal: sby is not installed" >&2
  echo "0 passed, 1 failed"
  exit 1
fi

proofs=()
for file in dv/formal/*.sby; do
  proofs+=("$(basename "$file" .sby)")
done

# One proof: status, engine, bound and seconds go to BUILD/NAME.result.
run_one() {
  local name="$1" file="dv/formal/$1.sby" start end status mode engine depth bound required
  start=$(date +%s)
  timeout "$limit" sby -f "$file" -d "$build/$name" >"$build/$name.log" 2>&1
  end=$(date +%s)
  status=$(awk '{print $1; exit}' "$build/$name/status" 2>/dev/null)
  [ -n "$status" ] || status=ERROR
  mode=$(awk '$1 == "mode" {print $2}' "$file")
  depth=$(awk '$1 == "depth" {print $2}' "$file")
  engine=$(awk '/^\[engines\]/ {getline; print; exit}' "$file")
  # A bounded proof passes only at or past the depth that its file states
  # it needs, in a "# required depth N" line.
  required=$(awk '$1 == "#" && $2 == "required" && $3 == "depth" {print $4}' "$file")
  case "$mode:$engine" in
    prove:abc*) bound="unbounded" ;;
    prove:*) bound="unbounded, k-induction depth ${depth:-20}" ;;
    bmc:*)
      bound="bounded, depth ${depth:-20} of ${required:-?} required"
      if [ "$status" = "PASS" ] && { [ -z "$required" ] || [ "${depth:-20}" -lt "$required" ]; }; then
        status="SHORT"
      fi
      ;;
    *) bound="mode ${mode:-?}" ; [ "$status" = "PASS" ] && status="MODE" ;;
  esac
  printf '%s\t%s\t%s\t%s\n' "$status" "$engine" "$bound" "$((end - start))" >"$build/$name.result"
}
export -f run_one
export build limit

rm -f "$build"/*.result
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

passed=0
failed=0
for name in "${proofs[@]}"; do
  IFS=$'\t' read -r status engine bound seconds <"$build/$name.result" || status=ERROR
  if [ "$status" = "PASS" ]; then
    verdict=PASS
    passed=$((passed + 1))
  else
    verdict=FAIL
    failed=$((failed + 1))
  fi
  printf '%s %-16s %-16s %-40s %5ss  %s\n' "$verdict" "$name" "${engine:-?}" "${bound:-?}" \
    "${seconds:-?}" "$([ "$verdict" = PASS ] || echo "(sby: ${status}, log $build/$name.log)")"
done
echo "${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ]
