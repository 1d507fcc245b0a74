#!/usr/bin/env bash
# Partitioned synthesis of bf_bridge in the stock OpenROAD flow, then static
# timing unit by unit at the slow and fast corners. Run by make synth.
#
# Environment: FLOW_HOME, SYNTH_DIR (work folder), SYNTH_JOBS (partitions
# synthesized at once), SYNTH_MIN_FREE_GB (free memory needed to start one),
# SYNTH_CORES, SYNTH_PARAMS (top-level parameters as
# "NAME VALUE ...", empty for full size), OPENSTA, PYTHON.
set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
: "${SYNTH_DIR:?}" "${FLOW_HOME:?}"
SYNTH_JOBS=${SYNTH_JOBS:-2}
SYNTH_CORES=${SYNTH_CORES:-2}
SYNTH_PARAMS=${SYNTH_PARAMS:-}
SYNTH_MIN_FREE_GB=${SYNTH_MIN_FREE_GB:-4}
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
# On a shared machine a partition starts only once SYNTH_MIN_FREE_GB are free
wait_memory() {
  local waited=0
  while [ "$(awk '/^MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)" -lt "${SYNTH_MIN_FREE_GB:-4}" ]; do
    if [ $waited -eq 0 ]; then
      stamp "  waiting for ${SYNTH_MIN_FREE_GB:-4} GB of free memory"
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
stamp "synthesis of $(wc -l < "$SYNTH_DIR/parts.txt") partitions, $SYNTH_JOBS at a time"
names=$(cut -d' ' -f1 "$SYNTH_DIR/parts.txt")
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

# 4. Stitch: every partition's netlist defines its module once
stamp "stitch"
netlist=$results/base/1_2_yosys.v
: > "$netlist"
for name in $names; do
  cat "$results/part_$name/1_2_yosys.v" >> "$netlist"
done
cp "$root/syn/constraints.sdc" "$results/base/1_2_yosys.sdc"

# 5. Static timing, unit by unit and one corner at a time, two units at
# once. The whole netlist, near five million cells, needs more memory in
# OpenSTA than the machine can spare, so every unit is linked on its own and
# a path between two units is checked against half a core period on each side.
stamp "timing"
for corner in WC BC; do
  flow_make print-${corner}_LIB_FILES | sed -n "s/^${corner}_LIB_FILES: //p" > "$SYNTH_DIR/libs_$corner"
done
mkdir -p "$SYNTH_DIR/timing"
rm -f "$SYNTH_DIR"/timing/*.rpt
export OPENSTA here
# shellcheck disable=SC2016
cut -d' ' -f1 "$SYNTH_DIR/units.txt" | xargs -P 2 -I{} bash -c '
  set -o pipefail
  parts=$(grep "^{} " "$SYNTH_DIR/units.txt" | cut -d" " -f2-)
  top=${parts%% *}
  for name in $parts; do
    cat "$results/part_$name/1_2_yosys.v"
  done > "$SYNTH_DIR/timing/{}.v"
  for corner in WC BC; do
    stamp "  {} $corner"
    NETLIST=$SYNTH_DIR/timing/{}.v TOP=$top PREFIX={} SDC=$root/syn/constraints.sdc CORNER=$corner \
      LIBS="$(cat "$SYNTH_DIR/libs_$corner")" REPORT=$SYNTH_DIR/timing/{}_$corner.rpt \
      "$OPENSTA" -no_splash -exit "$here/timing.tcl" > "$SYNTH_DIR/timing/{}_$corner.log" 2>&1 ||
      { stamp "  FAILED timing of {} at $corner"; exit 1; }
  done'
[ $? -eq 0 ] || fail "timing (see $SYNTH_DIR/steps.log)"
stamp "report"

# 6. Report
"$PYTHON" "$here/report.py" --parts "$SYNTH_DIR/parts.txt" --stats "$SYNTH_DIR/reports/$base" \
  --timing "$SYNTH_DIR"/timing/*.rpt
