#!/usr/bin/env bash
# Timing of the whole repaired bf_bridge netlist. Run by make synth after the
# units are repaired and timed, or alone on a synthesis folder (SYNTH_DIR).
set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
: "${SYNTH_DIR:?}"
OPENSTA=${OPENSTA:-sta}
results=$SYNTH_DIR/results/asap7/bf_bridge
whole=$SYNTH_DIR/whole

stamp() {
  echo "$(date -u +%H:%M:%S) $*" | tee -a "$SYNTH_DIR/steps.log"
}

rm -rf "$whole"
mkdir -p "$whole"

# The top partition, then every unit as repair wrote it, flat under its
# top module
awk '/^module bf_bridge[ (]/, /^endmodule/' "$results/part_bf_bridge/1_2_yosys.v" > "$whole/bf_bridge.v"
grep -q '^module bf_bridge' "$whole/bf_bridge.v" || { echo "no top module"; exit 1; }
while read -r unit parts; do
  [ -f "$SYNTH_DIR/timing/${unit}_repaired.v" ] || { echo "no repaired netlist of $unit"; exit 1; }
  cat "$SYNTH_DIR/timing/${unit}_repaired.v"
done < "$SYNTH_DIR/units.txt" >> "$whole/bf_bridge.v"
instances=$(grep -c '_ASAP7_75t_\|fakeregfile_' "$whole/bf_bridge.v")
echo "instances $instances" > "$whole/size"

# One OpenSTA run per corner. Each may hold SYNTH_WHOLE_GB (the free memory
# when it starts, by default) and fails with its peak when that is not
# enough, rather than push a shared machine into swap.
status=0
for corner in WC BC; do
  available=$(awk '/^MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
  limit=${SYNTH_WHOLE_GB:-$available}
  stamp "  bf_bridge $corner, $instances instances, within $limit GB"
  (
    ulimit -v $((limit * 1048576))
    WHOLE=1 NETLIST=$whole/bf_bridge.v TOP=bf_bridge PREFIX=bf_bridge SDC=$root/syn/constraints.sdc \
      CORNER=$corner LIBS="$(cat "$SYNTH_DIR/libs_$corner")" REPORT=$whole/bf_bridge_$corner.rpt \
      /usr/bin/time -v "$OPENSTA" -no_splash -exit "$here/timing.tcl"
  ) > "$whole/bf_bridge_$corner.log" 2>&1
  result=$?
  peak=$(awk -F': ' '/Maximum resident set size/ {printf "%.1f", $2 / 1048576}' "$whole/bf_bridge_$corner.log")
  seconds=$(awk -F': ' '/Elapsed \(wall clock\)/ {print $2}' "$whole/bf_bridge_$corner.log")
  echo "memory $corner ${peak:-unknown} $limit $result ${seconds:-unknown}" >> "$whole/size"
  if [ $result -ne 0 ] || [ "$(tail -1 "$whole/bf_bridge_$corner.rpt" 2> /dev/null)" != end ]; then
    rm -f "$whole/bf_bridge_$corner.rpt"
    stamp "  FAILED bf_bridge $corner, exit status $result, peak ${peak:-unknown} GB of $limit GB"
    status=1
  fi
done
exit $status
