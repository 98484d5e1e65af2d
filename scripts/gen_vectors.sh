#!/usr/bin/env bash
# Generate every vector set the tests read: gen_vectors.sh OUT_DIR
set -euo pipefail
out="$1"
mkdir -p "$out"

# UNIT VECTORS
python3 dv/tb/gen_cfma_vectors.py --out "$out/cfma"
python3 dv/tb/gen_chol_vectors.py --out "$out/chol"
python3 dv/tb/gen_cov_vectors.py --out "$out/cov"
python3 dv/tb/gen_spec_vectors.py --out "$out/spec"
python3 dv/tb/gen_sfu_vectors.py --out "$out/sfu"
python3 dv/tb/gen_snap_vectors.py --out "$out/snap"
python3 dv/tb/gen_snap_vectors.py --out "$out/snap_proof" --row-len 8

# MODEL VECTORS FOR THE TOP-LEVEL TESTS
python3 dv/model/gen_vectors.py --out "$out/model" --iqc-acceptance
python3 dv/tb/gen_top_vectors.py --out "$out/model"
python3 dv/model/gen_vectors.py --out "$out/model_proof" --proof-size
python3 dv/tb/gen_top_vectors.py --out "$out/model_proof" --proof-size
