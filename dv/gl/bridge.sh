#!/usr/bin/env bash
# Gate-level run of the whole reduced-size netlist in Icarus, called by make gl-bridge
set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
: "${GL_NETLIST:?}" "${GL_DIR:?}"
IVERILOG=${IVERILOG:-iverilog}
VVP=${VVP:-vvp}
GL_MEMORY_GB=${GL_MEMORY_GB:-$(awk '/^MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)}

fail() {
  echo "FAIL gl: $*"
  exit 1
}

# Tools, cell models and netlist
[ -n "${FLOW_HOME:-}" ] && [ -d "$FLOW_HOME" ] || fail "FLOW_HOME is not set"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
for model in "${cell_models[@]}"; do
  [ -f "$model" ] || fail "no cell model $model"
done
for tool in "$IVERILOG" "$VVP"; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[ -f "$GL_NETLIST" ] || fail "no netlist $GL_NETLIST (run make synth SYNTH_SIZE=small)"
newer=$(find "$root/rtl" -name '*.sv' -newer "$GL_NETLIST" | head -1)
[ -z "$newer" ] || fail "netlist is older than $newer (run make synth SYNTH_SIZE=small)"

# Compile
# The macro wrappers come from dv/models, the line storage from dv/gl, which
# starts unknown instead of random. Icarus takes about 10 KB per cell
# instance, so both steps are capped at GL_MEMORY_GB (the free memory by
# default) and fail rather than push a shared machine into swap.
mkdir -p "$GL_DIR"
ulimit -v $((GL_MEMORY_GB * 1048576))
start=$(date +%s)
"$IVERILOG" -g2012 -o "$GL_DIR/sim.vvp" -s tb_gl "${cell_models[@]}" "$GL_NETLIST" \
  "$root"/dv/models/fakeregfile_*.sv "$here/bf_regfile_model.sv" "$here/tb_gl.sv" \
  > "$GL_DIR/compile.log" 2>&1 || fail "compile within $GL_MEMORY_GB GB (see $GL_DIR/compile.log)"
compiled=$(date +%s)

# Run
"$VVP" -n "$GL_DIR/sim.vvp" +frames > "$GL_DIR/run.log" 2>&1
status=$?
finished=$(date +%s)
grep -E '^(PASS|FAIL|main path)' "$GL_DIR/run.log"
echo "gl: compile $((compiled - start)) s, simulation $((finished - compiled)) s"
[ $status -eq 0 ] || fail "vvp exit status $status (see $GL_DIR/run.log)"
grep -q '^FAIL' "$GL_DIR/run.log" && exit 1
grep -q '^PASS gl reset' "$GL_DIR/run.log" || fail "no reset result (see $GL_DIR/run.log)"
grep -q '^PASS gl main path' "$GL_DIR/run.log" || fail "no main path result (see $GL_DIR/run.log)"
echo "PASS gl"
