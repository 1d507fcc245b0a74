#!/usr/bin/env bash
# Layout of the blocks of the reduced bf_bridge in the stock OpenROAD flow.
# Run by make pnr.
set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
: "${PNR_DIR:?}" "${FLOW_HOME:?}"
PNR_CORES=${PNR_CORES:-3}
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

status=0
for block in $blocks; do
  instance=$(echo "$table" | awk -v block="$block" '$1 == block {print $2}')
  [ -n "$instance" ] || fail "$block is not in $here/blocks.txt"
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
  [ -n "$module" ] || fail "no module for $instance in $elab"
  canonical_log=$work/logs/asap7/$block/base/1_1_yosys_canonicalize.log
  if [ ! "$results/1_1_yosys_canonicalize.rtlil" -nt "$elab" ] || [ -e "$canonical_log" ]; then
    stamp "cut $block"
    rm -rf "$work"
    mkdir -p "$results"
    flow_make WORK_HOME="$work" DESIGN_NAME="$block" "$results/clock_period.txt" > "$work/period.log" 2>&1 ||
      fail "clock period of $block (see $work/period.log)"
    printf 'read_rtlil %s\nhierarchy -top \\%s\nrename \\%s %s\nwrite_rtlil %s\n' \
      "$elab" "$module" "$module" "$block" "$results/1_1_yosys_canonicalize.rtlil" > "$work/cut.ys"
    "$YOSYS" -q -l "$work/cut.log" -s "$work/cut.ys" > /dev/null 2>&1 || fail "cut of $block (see $work/cut.log)"
  fi

  # A report of an earlier run never stands for this one
  rm -f "$work/signoff.rpt"
  stamp "flow $block"
  if ! flow_make WORK_HOME="$work" DESIGN_NAME="$block" finish > "$work/flow.log" 2>&1; then
    stamp "FAILED flow of $block (see $work/flow.log)"
    status=1
    continue
  fi
  if [ -e "$canonical_log" ]; then
    stamp "FAILED $block, the flow elaborated it from the sources"
    status=1
    continue
  fi

  stamp "signoff $block"
  PNR_REPORT=$work/signoff.rpt flow_make WORK_HOME="$work" DESIGN_NAME="$block" run \
    RUN_SCRIPT="$here/signoff.tcl" RUN_LOG_NAME_STEM=7_signoff > "$work/signoff.log" 2>&1 ||
    { stamp "FAILED signoff of $block (see $work/signoff.log)"; status=1; }
done

stamp "report"
"$PYTHON" "$here/report.py" --dir "$PNR_DIR" $blocks || status=1
exit $status
