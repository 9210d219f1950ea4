#!/usr/bin/env bash
# ============================================================================
# run_model.sh : build and run one Murphi model
# ============================================================================
set -euo pipefail
name=$1
out=build/models
mkdir -p "$out"
command -v rumur > /dev/null || { echo "rumur is not installed (apt package rumur)"; exit 1; }
rumur --threads 2 --output "$out/$name.c" "model/$name.m"
cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
timeout 300 "$out/$name"
