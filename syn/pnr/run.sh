#!/usr/bin/env bash
# Layout of the blocks of the reduced bf_bridge in the stock OpenROAD flow.
# Run by make pnr.
set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
: "${PNR_DIR:?}" "${FLOW_HOME:?}"
PNR_CORES=${PNR_CORES:-2}
PNR_JOBS=${PNR_JOBS:-3}
PNR_BLOCK_GB=${PNR_BLOCK_GB:-6}
PNR_GB=${PNR_GB:-$(awk '/^MemTotal/ {print int($2 * 0.8 / 1048576)}' /proc/meminfo)}
PNR_PARAMS=${PNR_PARAMS:-}
PYTHON=${PYTHON:-python3}
YOSYS=${YOSYS:-yosys}

flow_make() {
  make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$here/config.mk" NUM_CORES="$PNR_CORES" "$@"
}
fail() {
  echo "FAIL pnr: $*"
  exit 1
}
stamp() {
  echo "$(date -u +%H:%M:%S) $*" | tee -a "$PNR_DIR/steps.log"
}

table=$(grep -v '^#' "$here/blocks.txt")
blocks=${PNR_BLOCKS:-$(echo "$table" | awk '{print $1}')}
mkdir -p "$PNR_DIR"

# Elaboration of the whole reduced bridge, so that every block keeps the
# parameters it has there
stamp "elaborate"
elab=$PNR_DIR/elab/results/asap7/bf_bridge/base/1_1_yosys_canonicalize.rtlil
flow_make WORK_HOME="$PNR_DIR/elab" DESIGN_NAME=bf_bridge VERILOG_TOP_PARAMS="$PNR_PARAMS" \
  "$elab" > "$PNR_DIR/elab.log" 2>&1 || fail "elaboration (see $PNR_DIR/elab.log)"

# The top-level pins of the table must be those of the design
stamp "top pins"
"$PYTHON" "$here/top_pins.py" --check --rtlil "$elab" --blocks "$here/blocks.txt" $blocks \
  > "$PNR_DIR/top_pins.log" 2>&1 || fail "top pins of blocks.txt (see $PNR_DIR/top_pins.log)"

# One block's cut, flow and sign-off report, in its own folder
layout_block() {
  local block=$1 instance module work results canonical_log
  instance=$(echo "$table" | awk -v block="$block" '$1 == block {print $2}')
  PNR_CLOCK=$(echo "$table" | awk -v block="$block" '$1 == block {print $3}')
  export PNR_CLOCK
  PNR_TOP_PINS=$(echo "$table" | awk -v block="$block" '$1 == block {print $4}')
  [ "$PNR_TOP_PINS" = - ] && PNR_TOP_PINS=
  export PNR_TOP_PINS
  work=$PNR_DIR/$block
  results=$work/results/asap7/$block/base
  mkdir -p "$results"

  # The block's module and everything below it, renamed to the block. The
  # cut is written after the clock period file, so that it is newer than
  # every input of the flow's own elaboration, which would otherwise start
  # again from the sources with the block's default parameters.
  module=$(sed -n 's/^module \\//p' "$elab" | awk -v tail="\$bf_bridge.$instance" \
    'substr($0, length($0) - length(tail) + 1) == tail {print; exit}')
  [ -n "$module" ] || { stamp "FAILED $block, no module for $instance"; return 1; }
  canonical_log=$work/logs/asap7/$block/base/1_1_yosys_canonicalize.log
  if [ ! "$results/1_1_yosys_canonicalize.rtlil" -nt "$elab" ] || [ -e "$canonical_log" ]; then
    stamp "cut $block"
    rm -rf "$work"
    mkdir -p "$results"
    flow_make WORK_HOME="$work" DESIGN_NAME="$block" "$results/clock_period.txt" > "$work/period.log" 2>&1 ||
      { stamp "FAILED clock period of $block (see $work/period.log)"; return 1; }
    printf 'read_rtlil %s\nhierarchy -top \\%s\nrename \\%s %s\nwrite_rtlil %s\n' \
      "$elab" "$module" "$module" "$block" "$results/1_1_yosys_canonicalize.rtlil" > "$work/cut.ys"
    "$YOSYS" -q -l "$work/cut.log" -s "$work/cut.ys" > /dev/null 2>&1 ||
      { stamp "FAILED cut of $block (see $work/cut.log)"; return 1; }
  fi

  # A report of an earlier run never stands for this one
  rm -f "$work/signoff.rpt"
  stamp "flow $block"
  if ! flow_make WORK_HOME="$work" DESIGN_NAME="$block" finish > "$work/flow.log" 2>&1; then
    stamp "FAILED flow of $block (see $work/flow.log)"
    return 1
  fi
  if [ -e "$canonical_log" ]; then
    stamp "FAILED $block, the flow elaborated it from the sources"
    return 1
  fi

  stamp "signoff $block"
  PNR_REPORT=$work/signoff.rpt flow_make WORK_HOME="$work" DESIGN_NAME="$block" run \
    RUN_SCRIPT="$here/signoff.tcl" RUN_LOG_NAME_STEM=7_signoff > "$work/signoff.log" 2>&1 ||
    { stamp "FAILED signoff of $block (see $work/signoff.log)"; return 1; }
  stamp "done $block"
}

# PNR_JOBS blocks at once, in the order of the table (largest first). A
# block starts only while PNR_BLOCK_GB of memory are free and the running
# blocks hold less than PNR_GB together, so that detailed routing, the
# largest step, never pushes the machine into swap.
for block in $blocks; do
  echo "$table" | awk -v block="$block" '$1 == block {found = 1} END {exit !found}' ||
    fail "$block is not in $here/blocks.txt"
done
declare -A running=()
status=0
finish_one() {
  local done_pid
  wait -n -p done_pid || status=1
  unset "running[$done_pid]"
}
for block in $blocks; do
  while [ ${#running[@]} -ge "$PNR_JOBS" ] ||
    { [ ${#running[@]} -gt 0 ] && [ $(((${#running[@]} + 1) * PNR_BLOCK_GB)) -gt "$PNR_GB" ]; }; do
    finish_one
  done
  waited=0
  while [ "$(awk '/^MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)" -lt "$PNR_BLOCK_GB" ]; do
    [ $waited -eq 1 ] || stamp "  waiting for $PNR_BLOCK_GB GB of free memory"
    waited=1
    sleep 10
  done
  layout_block "$block" &
  running[$!]=$block
done
while [ ${#running[@]} -gt 0 ]; do
  finish_one
done

stamp "report"
"$PYTHON" "$here/report.py" --dir "$PNR_DIR" $blocks || status=1
exit $status
