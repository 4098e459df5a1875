#!/bin/bash
set -u -o pipefail

obj=$1
jobs=$2
top_only=$3
shift 3
optimize=(OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0)
compile_jobs=$((jobs > 1 ? jobs - 1 : 1))

# PLAN
# The first Verilator run reads the whole netlist to plan the blocks, then holds that memory (over
# 6 GB for the gate) while its make file verilates them. It is stopped once the make file has
# started, and the make file is run here instead.
rm -rf "$obj"
"$@" &
planner=$!
while kill -0 "$planner" 2> /dev/null && ! pgrep -f "hier_verilation" -P "$(pgrep -d, -P "$planner")" > /dev/null 2>&1; do
  sleep 1
done
if ! kill -0 "$planner" 2> /dev/null; then
  wait "$planner" || { echo "FAIL plan"; exit 1; }
fi
kill_tree() {
  local child
  for child in $(pgrep -P "$1"); do kill_tree "$child"; done
  kill "$1" 2> /dev/null
}
kill_tree "$planner"
wait "$planner" 2> /dev/null
top_make=$(basename "$(ls "$obj"/*_hier.mk | head -n 1)")
top_args=${top_make%_hier.mk}__hierMkArgs.f
find "$obj" -mindepth 1 -maxdepth 1 -type d -exec rm -rf {} +

# Every block run would read the testbench and reference model too, which costs about 4 GB and a
# minute each, so the files listed in the top-only list are kept for the top level.
for args in "$obj"/*__hierMkArgs.f; do
  [ "$(basename "$args")" = "$top_args" ] && continue
  grep -vxF -f "$top_only" "$args" > "$args.blocks" && mv "$args.blocks" "$args"
done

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

make -C "$obj" -f "$top_make" -j 1 "${optimize[@]}" hier_verilation &
verilation=$!
status=0
while kill -0 "$verilation" 2> /dev/null; do
  compile_ready || status=1
  sleep 10
done
wait "$verilation" || { echo "FAIL verilate"; exit 1; }
compile_ready || status=1
[ "$status" -eq 0 ] || exit 1

# TOP LEVEL
make -C "$obj" -f "$top_make" -j "$jobs" "${optimize[@]}" hier_build
