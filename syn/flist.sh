#!/bin/sh
# Expand a Verilog file list into absolute paths
set -eu
root=$1
list=$2

expand() {
  while read -r entry rest; do
    case "$entry" in
      "" | "//"*) ;;
      -f) expand "$rest" ;;
      *) echo "$root/$entry" ;;
    esac
  done <"$root/$1"
}

expand "$list"
