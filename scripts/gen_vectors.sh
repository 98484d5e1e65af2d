#!/usr/bin/env bash
# Generate every vector set the tests read: gen_vectors.sh OUT_DIR
# JOBS generators run at once, and their logs are printed in list order.
set -euo pipefail
out="$1"
jobs="${JOBS:-2}"
[ "$jobs" -ge 1 ] || jobs=1
mkdir -p "$out/logs"

# Folder, generator and its arguments, longest first. The generators that
# share a folder write files of different names.
generators=(
  "model dv/model/gen_vectors.py --iqc-acceptance"
  "model dv/tb/gen_top_vectors.py"
  "cfma dv/tb/gen_cfma_vectors.py"
  "sfu dv/tb/gen_sfu_vectors.py"
  "chol dv/tb/gen_chol_vectors.py"
  "cov dv/tb/gen_cov_vectors.py"
  "model_proof dv/model/gen_vectors.py --proof-size"
  "snap dv/tb/gen_snap_vectors.py"
  "snap_proof dv/tb/gen_snap_vectors.py --row-len 8"
  "spec dv/tb/gen_spec_vectors.py"
  "model_proof dv/tb/gen_top_vectors.py --proof-size"
)

declare -A index_of
declare -A status_of
running=0
start_generator() {
  local folder script arguments
  read -r folder script arguments <<< "${generators[$1]}"
  mkdir -p "$out/$folder"
  # shellcheck disable=SC2086
  python3 "$script" --out "$out/$folder" $arguments >"$out/logs/$1.log" 2>&1 &
  index_of[$!]="$1"
  running=$((running + 1))
}
wait_generator() {
  local finished status=0
  wait -n -p finished || status=$?
  status_of[${index_of[$finished]}]="$status"
  unset "index_of[$finished]"
  running=$((running - 1))
}

for index in "${!generators[@]}"; do
  [ "$running" -lt "$jobs" ] || wait_generator
  start_generator "$index"
done
while [ "$running" -gt 0 ]; do
  wait_generator
done

failed=0
for index in "${!generators[@]}"; do
  cat "$out/logs/$index.log"
  if [ "${status_of[$index]}" != "0" ]; then
    echo "gen_vectors: ${generators[$index]} exited with ${status_of[$index]}"
    failed=1
  fi
done
exit "$failed"
