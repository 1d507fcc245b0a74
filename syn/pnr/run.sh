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
PNR_STOP=${PNR_STOP:-}
# Cells of one layout run, as in report.py
PNR_MAX_CELLS=40000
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

# A row's sixth column may set top-level parameters of its own (NAME=value,
# comma separated), for a block that is past the cell limit at the sizes of
# the reduced bridge. Its elaboration folder is named after them.
row_field() {
  echo "$table" | awk -v block="$1" -v field="$2" '$1 == block {print $field}'
}
row_sizes() {
  local sizes
  sizes=$(row_field "$1" 6)
  [ "$sizes" = - ] || echo "$sizes"
}
elab_name() {
  if [ -z "$1" ]; then
    echo elab
  else
    echo "elab-$(echo "$1" | tr '=,' '--')"
  fi
}
elab_params() {
  local params=" $PNR_PARAMS " pair
  for pair in ${1//,/ }; do
    [[ "$params" == *" ${pair%%=*} "* ]] || return 1
    params=$(echo "$params" | sed -E "s/ ${pair%%=*} [^ ]+ / ${pair%%=*} ${pair#*=} /")
  done
  echo $params
}
rtlil_of() {
  echo "$PNR_DIR/$(elab_name "$1")/results/asap7/bf_bridge/base/1_1_yosys_canonicalize.rtlil"
}

# Elaboration of the whole reduced bridge, so that every block keeps the
# parameters it has there, once for each set of sizes
for block in $blocks; do
  echo "$table" | awk -v block="$block" '$1 == block {found = 1} END {exit !found}' ||
    fail "$block is not in $here/blocks.txt"
done
mapfile -t size_sets < <(for block in $blocks; do printf '%s\n' "$(row_sizes "$block")"; done | sort -u)
for sizes in "${size_sets[@]}"; do
  name=$(elab_name "$sizes")
  params=$(elab_params "$sizes") || fail "$sizes sets a parameter that the reduced bridge does not have"
  stamp "elaborate${sizes:+ with $sizes}"
  flow_make WORK_HOME="$PNR_DIR/$name" DESIGN_NAME=bf_bridge VERILOG_TOP_PARAMS="$params" \
    "$(rtlil_of "$sizes")" > "$PNR_DIR/$name.log" 2>&1 || fail "elaboration (see $PNR_DIR/$name.log)"

  # The top-level pins of the table must be those of the design
  stamp "top pins${sizes:+ with $sizes}"
  group=$(for block in $blocks; do [ "$(row_sizes "$block")" != "$sizes" ] || echo "$block"; done)
  # shellcheck disable=SC2086
  "$PYTHON" "$here/top_pins.py" --check --rtlil "$(rtlil_of "$sizes")" --blocks "$here/blocks.txt" $group \
    > "$PNR_DIR/top_pins${sizes:+-$name}.log" 2>&1 ||
    fail "top pins of blocks.txt (see $PNR_DIR/top_pins${sizes:+-$name}.log)"
done

# Modules of the instances that a row cuts out, one line each. A generate
# index [*] stands for every index.
cut_modules() {
  local instance=$1 children=$2 child pattern found
  for child in ${children//,/ }; do
    pattern=$(printf '%s' "\$bf_bridge.$instance.$child" |
      sed -e 's/[].[$]/\\&/g' -e 's/\\\[\*\\\]/\\[[0-9]+\\]/g')
    found=$(sed -n 's/^module \\//p' "$elab" | grep -E "${pattern}\$") || return 1
    echo "$found"
  done
}

# Yosys script of a cut row. The cut instances become black boxes, the rest
# is flattened, and expose -evert turns the connections of the black boxes
# into ports. Selection patterns take ? for the brackets of a generate index.
cut_script() {
  local module=$1 block=$2 output=$3 patterns
  shift 3
  patterns=$(printf '%s\n' "$@" | sed 's/[][]/?/g')
  echo "read_rtlil $elab"
  echo "hierarchy -top \\$module"
  echo "blackbox $(echo "$patterns" | paste -sd ' ')"
  echo "flatten"
  echo "cd \\$module"
  echo "expose -evert $(echo "$patterns" | sed 's/^/t:/' | paste -sd ' ')"
  echo "cd"
  echo "delete $(echo "$patterns" | sed 's/^/=/' | paste -sd ' ')"
  echo "hierarchy -top \\$module"
  echo "opt_clean"
  echo "rename \\$module $block"
  echo "write_rtlil $output"
}

# Clock ports of a block by its clock column
clock_ports() {
  case $1 in
    *:*) echo wr_clk,rd_clk ;;
    *) echo clk ;;
  esac
}

# One block's cut, flow and sign-off report, in its own folder
layout_block() {
  local block=$1 instance children module work results canonical_log cells elab
  local listed_pins cut_pins cut_list
  local -a cut_children
  instance=$(row_field "$block" 2)
  PNR_CLOCK=$(row_field "$block" 3)
  export PNR_CLOCK
  listed_pins=$(row_field "$block" 4)
  [ "$listed_pins" = - ] && listed_pins=
  children=$(row_field "$block" 5)
  [ "$children" = - ] && children=
  elab=$(rtlil_of "$(row_sizes "$block")")
  PNR_TOP_PINS=$listed_pins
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
    if [ -z "$children" ]; then
      printf 'read_rtlil %s\nhierarchy -top \\%s\nrename \\%s %s\nwrite_rtlil %s\n' \
        "$elab" "$module" "$module" "$block" "$results/1_1_yosys_canonicalize.rtlil" > "$work/cut.ys"
    else
      cut_list=$(cut_modules "$instance" "$children") ||
        { stamp "FAILED $block, a cut instance of $children is not in the design"; return 1; }
      mapfile -t cut_children <<< "$cut_list"
      cut_script "$module" "$block" "$work/evert.rtlil" "${cut_children[@]}" > "$work/cut.ys"
    fi
    "$YOSYS" -q -l "$work/cut.log" -s "$work/cut.ys" > /dev/null 2>&1 ||
      { stamp "FAILED cut of $block (see $work/cut.log)"; return 1; }

    # Ports of the cut instances without a path in the block go, and the
    # rest get plain names
    if [ -n "$children" ]; then
      "$PYTHON" "$here/cut.py" --input "$work/evert.rtlil" --output "$results/1_1_yosys_canonicalize.rtlil" \
        --top "$block" --keep "$(clock_ports "$PNR_CLOCK")" --top-pins "$listed_pins" \
        --pins-out "$work/top_pins.txt" > "$work/ports.log" 2>&1 ||
        { stamp "FAILED port cut of $block (see $work/ports.log)"; return 1; }
    fi
  fi
  if [ -n "$children" ]; then
    [ -f "$work/top_pins.txt" ] || { stamp "FAILED $block, no top pins of its cut"; return 1; }
    PNR_TOP_PINS=$(cat "$work/top_pins.txt")
    cut_pins=$(comm -23 <(echo "$listed_pins" | tr ',' '\n' | cut -d: -f2 | sort) \
      <(echo "$PNR_TOP_PINS" | tr ',' '\n' | cut -d: -f2 | sort) | paste -sd ' ')
    [ -z "$cut_pins" ] || stamp "  $block has no path to the top pins $cut_pins"
  fi
  export PNR_TOP_PINS

  # Synthesis first, so that a block past the cell limit of a layout fails
  # before placement rather than hours later. PNR_STOP=synth ends here.
  stamp "synthesize $block"
  flow_make WORK_HOME="$work" DESIGN_NAME="$block" synth > "$work/synth.log" 2>&1 ||
    { stamp "FAILED synthesis of $block (see $work/synth.log)"; return 1; }
  [ ! -e "$canonical_log" ] || { stamp "FAILED $block, the flow elaborated it from the sources"; return 1; }
  cells=$(awk '$3 == "cells" {print $1; exit}' "$work/reports/asap7/$block/base/synth_stat.txt")
  [ -n "$cells" ] || { stamp "FAILED $block, no cell count in synth_stat.txt"; return 1; }
  if [ "$cells" -gt "$PNR_MAX_CELLS" ]; then
    stamp "FAILED $block, $cells cells after synthesis, more than $PNR_MAX_CELLS"
    return 1
  fi
  stamp "synthesized $block: $cells cells"
  [ "$PNR_STOP" != synth ] || return 0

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

if [ "$PNR_STOP" = synth ]; then
  [ $status -eq 0 ] || fail "synthesis of a block (see $PNR_DIR/steps.log)"
  exit 0
fi
stamp "report"
"$PYTHON" "$here/report.py" --dir "$PNR_DIR" $blocks || status=1
exit $status
