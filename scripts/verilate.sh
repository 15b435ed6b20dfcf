#!/usr/bin/env bash
# Run Verilator after creating its output folder and the folders above it
set -eu
prev=""
for arg in "$@"; do
  if [ "$prev" = "--Mdir" ]; then
    mkdir -p "$arg"
  fi
  prev=$arg
done
exec "${VERILATOR:-verilator}" "$@"
