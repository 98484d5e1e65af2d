#!/usr/bin/env bash
# Generate every vector set the tests read: gen_vectors.sh OUT_DIR
set -euo pipefail
out="$1"
mkdir -p "$out"
