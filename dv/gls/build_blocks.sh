#!/bin/bash
set -u -o pipefail

obj=$1
jobs=$2
shift 2
optimize=(OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0)
compile_jobs=$((jobs > 1 ? jobs - 1 : 1))

# BLOCKS
# Verilator verilates the hierarchical blocks one at a time, so each block's C++ is compiled on the
# other jobs as soon as its own verilation has ended.
compile_ready() {
  local dir name
  for dir in "$obj"/V*/; do
    [ -d "$dir" ] || continue
    name=$(basename "$dir")
    [ -e "$dir/.compiled" ] && continue
    [ -e "$dir/${name}__verFiles.dat" ] || continue
    pgrep -f "${name}__hierMkArgs.f" > /dev/null && continue
    echo "compile $name"
    if ! make -C "$obj/$name" -f "$name.mk" VM_PREFIX="$name" -j "$compile_jobs" "${optimize[@]}"; then
      echo "FAIL compile $name"
      return 1
    fi
    touch "$dir/.compiled"
  done
}

rm -f "$obj"/V*/.compiled
"$@" &
verilator_pid=$!
status=0
while kill -0 "$verilator_pid" 2> /dev/null; do
  compile_ready || status=1
  sleep 10
done
wait "$verilator_pid" || { echo "FAIL verilate"; exit 1; }
compile_ready || status=1
[ "$status" -eq 0 ] || exit 1

# TOP LEVEL
top_make=$(ls "$obj"/*_hier.mk | head -n 1)
make -C "$obj" -f "$(basename "$top_make")" -j "$jobs" "${optimize[@]}" hier_build
