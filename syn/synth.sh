#!/usr/bin/env bash
# Partitioned synthesis of bf_bridge in the stock OpenROAD flow, then static
# timing unit by unit at the slow and fast corners. Run by make synth.
#
# Environment: FLOW_HOME, SYNTH_DIR (work folder), SYNTH_JOBS (partitions
# synthesized at once), SYNTH_MIN_FREE_GB (free memory needed to start one),
# SYNTH_TIMING_JOBS and SYNTH_TIMING_GB (units repaired and timed at once,
# and the memory they may hold together), SYNTH_CORES, SYNTH_PARAMS
# (top-level parameters as "NAME VALUE ...", empty for full size), SYNTH_STOP
# (netlist to end after the stitch), SYNTH_UNIT (module of one unit, whose
# partitions alone are synthesized and counted), SYNTH_WHOLE_GB (memory of the
# whole-netlist timing), OPENROAD, OPENSTA, PYTHON.
set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
: "${SYNTH_DIR:?}" "${FLOW_HOME:?}"
SYNTH_JOBS=${SYNTH_JOBS:-2}
SYNTH_CORES=${SYNTH_CORES:-2}
SYNTH_PARAMS=${SYNTH_PARAMS:-}
SYNTH_STOP=${SYNTH_STOP:-}
SYNTH_UNIT=${SYNTH_UNIT:-}
SYNTH_MIN_FREE_GB=${SYNTH_MIN_FREE_GB:-4}
SYNTH_TIMING_JOBS=${SYNTH_TIMING_JOBS:-2}
SYNTH_TIMING_GB=${SYNTH_TIMING_GB:-12}
OPENROAD=${OPENROAD:-openroad}
OPENSTA=${OPENSTA:-sta}
PYTHON=${PYTHON:-python3}

flow_make() {
  make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" \
    WORK_HOME="$SYNTH_DIR" NUM_CORES="$SYNTH_CORES" VERILOG_TOP_PARAMS="$SYNTH_PARAMS" "$@"
}
fail() {
  echo "FAIL synth: $*"
  exit 1
}
stamp() {
  echo "$(date -u +%H:%M:%S) $*" | tee -a "$SYNTH_DIR/steps.log"
}
# On a shared machine a step starts only once its memory (SYNTH_MIN_FREE_GB
# for a partition) is free
wait_memory() {
  local need=${1:-${SYNTH_MIN_FREE_GB:-4}} waited=0
  while [ "$(awk '/^MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)" -lt "$need" ]; do
    if [ $waited -eq 0 ]; then
      stamp "  waiting for $need GB of free memory"
    fi
    waited=1
    sleep 10
  done
}

base=asap7/bf_bridge
results=$SYNTH_DIR/results/$base
mkdir -p "$SYNTH_DIR"
: > "$SYNTH_DIR/steps.log"

# 1. Elaboration: the flow's own canonicalize step, on the whole design
stamp "canonicalize"
flow_make "$results/base/1_1_yosys_canonicalize.rtlil" > "$SYNTH_DIR/flow.log" 2>&1 ||
  fail "canonicalize (see $SYNTH_DIR/flow.log)"

# 2. Copies of a module are merged into one, and the design is cut into one
# design per partition with the partitions below it as black boxes. The
# split is not run again while its input and script are older.
canonical=$results/base/1_1_yosys_canonicalize.rtlil
if [ "$SYNTH_DIR/parts.txt" -nt "$canonical" ] && [ "$SYNTH_DIR/parts.txt" -nt "$here/split.py" ]; then
  stamp "split is up to date"
else
  stamp "split"
  "$PYTHON" "$here/split.py" --input "$canonical" --root "$results" --list "$SYNTH_DIR/parts.txt" \
    --units "$SYNTH_DIR/units.txt" > "$SYNTH_DIR/split.log" 2>&1 || fail "split (see $SYNTH_DIR/split.log)"
fi

# 3. The flow's synthesis script on each partition, SYNTH_JOBS at a time,
# largest first (the split writes them in that order, the top last). A
# partition is not synthesized again while its design and the configuration
# are unchanged.
names=$(cut -d' ' -f1 "$SYNTH_DIR/parts.txt")
if [ -n "$SYNTH_UNIT" ]; then
  unit_parts=$(awk -v unit="$SYNTH_UNIT" '$2 == unit {$1 = ""; print; exit}' "$SYNTH_DIR/units.txt")
  [ -n "$unit_parts" ] || fail "no unit $SYNTH_UNIT in $SYNTH_DIR/units.txt"
  names=$(printf '%s\n' $names | grep -Fx -f <(printf '%s\n' $unit_parts))
fi
stamp "synthesis of $(echo "$names" | wc -w) partitions, $SYNTH_JOBS at a time"
export -f flow_make stamp wait_memory
export root SYNTH_DIR SYNTH_MIN_FREE_GB SYNTH_CORES SYNTH_PARAMS FLOW_HOME results
# shellcheck disable=SC2016
printf '%s\n' $names | xargs -P "$SYNTH_JOBS" -I{} bash -c '
  part=$results/part_{}
  input=$(cat "$part/1_1_yosys_canonicalize.rtlil" "$root/syn/config.mk" | md5sum | cut -d" " -f1)
  if [ -f "$part/1_2_yosys.v" ] && [ "$(cat "$part/input.md5" 2>/dev/null)" = "$input" ]; then
    stamp "  up to date {}"
    exit 0
  fi
  rm -f "$part/input.md5"
  wait_memory
  stamp "  start {}"
  if flow_make do-yosys FLOW_VARIANT=part_{} DESIGN_NAME={} \
      > "$SYNTH_DIR/flow_{}.log" 2>&1; then
    echo "$input" > "$part/input.md5"
    stamp "  done {} ($(grep -h "^Elapsed time" "$SYNTH_DIR/logs/asap7/bf_bridge/part_{}/1_2_yosys.log" | tail -1))"
  else
    stamp "  FAILED {}"
    exit 1
  fi'
status=$?
[ $status -eq 0 ] || fail "synthesis of a partition (see $SYNTH_DIR/steps.log)"

# A single unit ends with its cell count
if [ -n "$SYNTH_UNIT" ]; then
  stamp "report of $SYNTH_UNIT, no stitch, repair or timing (SYNTH_UNIT)"
  exec "$PYTHON" "$here/report.py" --parts "$SYNTH_DIR/parts.txt" --stats "$SYNTH_DIR/reports/$base" \
    --units "$SYNTH_DIR/units.txt" --unit "$SYNTH_UNIT"
fi

# 4. Stitch: every partition's netlist defines its module once
stamp "stitch"
netlist=$results/base/1_2_yosys.v
: > "$netlist"
for name in $names; do
  cat "$results/part_$name/1_2_yosys.v" >> "$netlist"
done
cp "$root/syn/constraints.sdc" "$results/base/1_2_yosys.sdc"
if [ "$SYNTH_STOP" = netlist ]; then
  stamp "netlist written, repair, timing and report not run (SYNTH_STOP=netlist)"
  exit 0
fi

# 5. Electrical and hold repair and static timing, unit by unit. The repair
# of the whole netlist, near five million cells, needs more memory than the
# machine can spare, so every unit is linked on its own and a path between
# two units is checked against half a core period on each side. OpenROAD
# builds the buffer trees and the hold buffers of the unit at both corners,
# then OpenSTA times the repaired netlist at each corner.
stamp "repair and timing"
for corner in WC BC; do
  flow_make print-${corner}_LIB_FILES | sed -n "s/^${corner}_LIB_FILES: //p" > "$SYNTH_DIR/libs_$corner"
done
for name in TECH_LEF SC_LEF ADDITIONAL_LEFS; do
  flow_make print-$name | sed -n "s/^$name: //p"
done | tr '\n' ' ' > "$SYNTH_DIR/lefs"
flow_make print-DONT_USE_CELLS | sed -n "s/^DONT_USE_CELLS: //p" > "$SYNTH_DIR/dont_use"
for list in libs_WC libs_BC lefs dont_use; do
  [ -n "$(tr -d ' ' < "$SYNTH_DIR/$list")" ] || fail "the flow gave no $list"
done
mkdir -p "$SYNTH_DIR/timing"

# Unit ports wired straight to a top-level pin take that pin's delays, as
# the ports of a layout block do, so that a core output meets its -100 ps
# minimum delay inside its unit. The XGMII ports of bf_mac are left out,
# because the SDC gives them their own clocks in the unit as at the top.
awk '{print $2, $1, "core", "-"}' "$SYNTH_DIR/units.txt" > "$SYNTH_DIR/timing/units_table.txt"
"$PYTHON" "$root/syn/pnr/top_pins.py" --rtlil "$canonical" --blocks "$SYNTH_DIR/timing/units_table.txt" \
  > "$SYNTH_DIR/timing/top_pins.txt" 2> "$SYNTH_DIR/timing/top_pins.log" ||
  fail "top-level pins of the units (see $SYNTH_DIR/timing/top_pins.log)"

time_unit() {
  local unit=$1 parts top corner
  parts=$(grep "^$unit " "$SYNTH_DIR/units.txt" | cut -d' ' -f2-)
  top=${parts%% *}
  for name in $parts; do
    cat "$results/part_$name/1_2_yosys.v"
  done > "$SYNTH_DIR/timing/$unit.v"

  PNR_TOP_PINS=$(awk -v top="$top" '$1 == top && $2 != "-" {print $2}' "$SYNTH_DIR/timing/top_pins.txt" |
    tr ',' '\n' | grep -v '^xgmii_' | paste -sd,)
  export PNR_TOP_PINS

  # A unit whose netlist, top pins, scripts, SDC and libraries are those of
  # its last complete run keeps that run's reports
  local key
  key=$(cat "$SYNTH_DIR/timing/$unit.v" "$here/repair.tcl" "$here/timing.tcl" \
    "$root/syn/constraints.sdc" "$SYNTH_DIR/libs_WC" "$SYNTH_DIR/libs_BC" "$SYNTH_DIR/lefs" \
    "$SYNTH_DIR/dont_use" <(echo "$top $PNR_TOP_PINS") | md5sum | cut -d' ' -f1)
  if [ "$(cat "$SYNTH_DIR/timing/$unit.key" 2> /dev/null)" = "$key" ] &&
    [ -f "$SYNTH_DIR/timing/$unit.repair" ] && [ -f "$SYNTH_DIR/timing/${unit}_WC.rpt" ] &&
    [ -f "$SYNTH_DIR/timing/${unit}_BC.rpt" ]; then
    stamp "  $unit is up to date"
    return 0
  fi
  rm -f "$SYNTH_DIR/timing/$unit.key" "$SYNTH_DIR/timing/$unit.repair" \
    "$SYNTH_DIR/timing/${unit}"_[WB]C.rpt*

  stamp "  $unit repair"
  NETLIST=$SYNTH_DIR/timing/$unit.v TOP=$top SDC=$root/syn/constraints.sdc \
    LEFS="$(cat "$SYNTH_DIR/lefs")" LIBS_WC="$(cat "$SYNTH_DIR/libs_WC")" \
    LIBS_BC="$(cat "$SYNTH_DIR/libs_BC")" DONT_USE="$(cat "$SYNTH_DIR/dont_use")" \
    OUTPUT=$SYNTH_DIR/timing/${unit}_repaired.v REPORT=$SYNTH_DIR/timing/$unit.repair.new \
    /usr/bin/time -v -o "$SYNTH_DIR/timing/${unit}_repair.usage" \
    "$OPENROAD" -no_splash -exit "$here/repair.tcl" > "$SYNTH_DIR/timing/${unit}_repair.log" 2>&1 ||
    { stamp "  FAILED repair of $unit"; return 1; }
  echo "$unit $(cat "$SYNTH_DIR/timing/$unit.repair.new")" > "$SYNTH_DIR/timing/$unit.repair"
  rm -f "$SYNTH_DIR/timing/$unit.repair.new"
  stamp "  $unit repaired ($(usage "$SYNTH_DIR/timing/${unit}_repair.usage"))"

  for corner in WC BC; do
    stamp "  $unit $corner"
    NETLIST=$SYNTH_DIR/timing/${unit}_repaired.v TOP=$top PREFIX=$unit SDC=$root/syn/constraints.sdc \
      CORNER=$corner LIBS="$(cat "$SYNTH_DIR/libs_$corner")" REPORT=$SYNTH_DIR/timing/${unit}_$corner.rpt \
      /usr/bin/time -v -o "$SYNTH_DIR/timing/${unit}_$corner.usage" \
      "$OPENSTA" -no_splash -exit "$here/timing.tcl" > "$SYNTH_DIR/timing/${unit}_$corner.log" 2>&1 ||
      { stamp "  FAILED timing of $unit at $corner"; return 1; }
    stamp "  $unit $corner timed ($(usage "$SYNTH_DIR/timing/${unit}_$corner.usage"))"
  done
  echo "$key" > "$SYNTH_DIR/timing/$unit.key"
}

# Wall time and peak memory of one run, from /usr/bin/time -v
usage() {
  awk -F': ' '/Elapsed \(wall clock\)/ {elapsed = $2}
    /Maximum resident set size/ {peak = $2 / 1048576}
    END {printf "%s, peak %.1f GB", elapsed, peak}' "$1"
}

# Units largest first. OpenROAD takes about 6 KB a cell and OpenSTA less,
# so a unit holds 1 GB and 6 KB a cell of SYNTH_TIMING_GB until it is done,
# and a small unit can run beside the largest.
while read -r unit parts; do
  cells=0
  for name in $parts; do
    copies=$(awk -v name="$name" '$1 == name {print $2}' "$SYNTH_DIR/parts.txt")
    each=$(grep -c '_ASAP7_75t_\|fakeregfile_' "$results/part_$name/1_2_yosys.v")
    cells=$((cells + copies * each))
  done
  echo "$cells $unit"
done < "$SYNTH_DIR/units.txt" | sort -rn > "$SYNTH_DIR/timing/order.txt"

declare -A holding=()
committed=0
failed=0
finish_one() {
  local done_pid
  wait -n -p done_pid || failed=1
  committed=$((committed - holding[$done_pid]))
  unset "holding[$done_pid]"
}
while read -r cells unit; do
  need=$((cells * 6 / 1048576 + 1))
  while [ ${#holding[@]} -ge "$SYNTH_TIMING_JOBS" ] ||
    { [ ${#holding[@]} -gt 0 ] && [ $((committed + need)) -gt "$SYNTH_TIMING_GB" ]; }; do
    finish_one
  done
  wait_memory "$need"
  time_unit "$unit" &
  holding[$!]=$need
  committed=$((committed + need))
done < "$SYNTH_DIR/timing/order.txt"
while [ ${#holding[@]} -gt 0 ]; do
  finish_one
done
[ $failed -eq 0 ] || fail "repair or timing of a unit (see $SYNTH_DIR/steps.log)"

# 6. The repaired units stitched under the top and timed whole
stamp "whole-netlist timing"
SYNTH_DIR=$SYNTH_DIR OPENSTA=$OPENSTA bash "$here/whole.sh" ||
  stamp "  FAILED whole-netlist timing (see $SYNTH_DIR/whole)"
stamp "report"

# 7. Report
"$PYTHON" "$here/report.py" --parts "$SYNTH_DIR/parts.txt" --stats "$SYNTH_DIR/reports/$base" \
  --units "$SYNTH_DIR/units.txt" --repair "$SYNTH_DIR"/timing/*.repair --timing "$SYNTH_DIR"/timing/*.rpt \
  --whole "$SYNTH_DIR/whole"
