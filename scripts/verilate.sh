#!/usr/bin/env bash
# Run Verilator after creating its output folder and the folders above it
set -eu

# With IBS_COVERAGE_DIR set, build the simulator as NAME.bin behind a NAME
# script that gives every run its own coverage file in that folder
cov_dir=${IBS_COVERAGE_DIR:-}
root=$(cd "$(dirname "$0")/.." && pwd)
args=()
prev=""
mdir=""
exe=""
for arg in "$@"; do
  if [ "$prev" = "--Mdir" ]; then
    mkdir -p "$arg"
    mdir=$arg
  fi
  if [ "$prev" = "-o" ] && [ -n "$cov_dir" ]; then
    exe=$arg
    arg=$arg.bin
  fi
  args+=("$arg")
  prev=$arg
done

if [ -z "$cov_dir" ]; then
  exec "${VERILATOR:-verilator}" "${args[@]}"
fi

"${VERILATOR:-verilator}" --coverage-line --coverage-user -CFLAGS -DVL_USER_FATAL "${args[@]}" \
  "$root/dv/coverage/ibs_cov_exit.cpp"

# Write the run script
if [ -n "$exe" ]; then
  wrapper=${mdir:-obj_dir}/$exe
  cat >"$wrapper.tmp" <<SCRIPT
#!/bin/sh
# Run $exe.bin with its own coverage file (written by scripts/verilate.sh)
dir=\${IBS_COVERAGE_DIR:-$cov_dir}
mkdir -p "\$dir"
exec "\$0.bin" "\$@" "+verilator+coverage+file+\$dir/\${IBS_TEST:-run}.\$\$.dat"
SCRIPT
  chmod +x "$wrapper.tmp"
  mv "$wrapper.tmp" "$wrapper"
fi
