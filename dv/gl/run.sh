#!/usr/bin/env bash
# Gate-level runs of the routed layout blocks, called by make gl
set -u -o pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
: "${PNR_DIR:?}" "${GL_DIR:?}"
IVERILOG=${IVERILOG:-iverilog}
VVP=${VVP:-vvp}
VERILATOR=${VERILATOR:-verilator}
PYTHON=${PYTHON:-python3}
JOBS=${JOBS:-2}
GL_MEMORY_GB=${GL_MEMORY_GB:-$(awk '/^MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)}

table=$(grep -v '^#' "$root/syn/pnr/blocks.txt")
units=$(grep -v '^#' "$here/units.txt")
blocks=${GL_BLOCKS:-$(echo "$table" | awk '{print $1}')}

fail() {
  echo "FAIL gl: $*"
  exit 1
}

# Tools and cell models
[ -n "${FLOW_HOME:-}" ] && [ -d "$FLOW_HOME" ] || fail "FLOW_HOME is not set"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
for model in "${cell_models[@]}"; do
  [ -f "$model" ] || fail "no cell model $model"
done

# Verilator builds take the flip-flops from dv/gl/asap7_seq_models.sv, so a
# netlist with any other sequential cell cannot run there
sim_models=()
for model in "${cell_models[@]}"; do
  case "$model" in
    *_SEQ_*) seq_library=$model ;;
    *) sim_models+=("$model") ;;
  esac
done
[ -n "${seq_library:-}" ] || fail "no sequential cell library in $cells"
sim_models+=("$here/asap7_seq_models.sv")
seq_cells=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$seq_library")
seq_modelled=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$here/asap7_seq_models.sv")
for tool in "$IVERILOG" "$VVP" "$VERILATOR" "$PYTHON"; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
regfiles=("$root"/dv/models/fakeregfile_*.sv)
newest_rtl=$(find "$root/rtl" -name '*.sv' -printf '%T@ %p\n' | sort -n | tail -1 | cut -d' ' -f2)

# The unit file lists name other lists with -f, and a gate-level build
# needs them flat
expand_list() {
  local line
  while read -r line; do
    case "$line" in
      '' | '#'*) ;;
      -f\ *) expand_list "$root/${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}

# Source list of a unit test on the netlist. The module's own source gives
# way to the netlist. The checkers stay in, but a bind into the module itself
# would look at RTL signals that the netlist no longer has, so every file with
# binds is copied into the build folder without those, and without the binds
# of the checkers given after the module.
netlist_files() {
  local build=$1 source=$2 module=$3 file copy copies=0 checker
  local options=()
  shift 3
  for checker in "$@"; do
    options+=(--checker "$checker")
  done
  rm -rf "$build/binds"
  mkdir -p "$build/binds"
  : > "$build/binds.log"
  while read -r file; do
    case "$file" in
      "$source") ;;
      +incdir+*) echo "+incdir+$root/${file#+incdir+}" ;;
      +*) echo "$file" ;;
      *)
        if grep -qE '\bbind[[:space:]]+[A-Za-z_]' "$root/$file"; then
          copies=$((copies + 1))
          copy=$build/binds/${copies}_$(basename "$file")
          "$PYTHON" "$here/bind_filter.py" --module "$module" "${options[@]}" --source "$root/$file" \
            --output "$copy" >> "$build/binds.log" 2>&1 || return 1
          echo "$copy"
        else
          echo "$root/$file"
        fi
        ;;
    esac
  done < "$build/rtl.f" > "$build/files.f"
}

build_test() {
  local build=$1
  shift
  rm -rf "$build/obj"
  "$VERILATOR" --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --x-assign unique \
    --x-initial unique -O1 -j "$JOBS" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" \
    --Mdir "$build/obj" --top-module "tb_$test" \
    -f "$build/files.f" "$build/wrapper.sv" "${sim_models[@]}" "${regfiles[@]}" \
    "$root/dv/models/bf_regfile_model.sv" "$@" -o Vtb > "$build/build.log" 2>&1
}

status=0
passed=0
mkdir -p "$GL_DIR"
for block in $blocks; do
  row=$(echo "$table" | awk -v block="$block" '$1 == block')
  [ -n "$row" ] || fail "$block is not in syn/pnr/blocks.txt"
  clock=$(echo "$row" | awk '{print $3}')
  clock=${clock:-core}
  netlist=$PNR_DIR/$block/results/asap7/$block/base/6_final.v
  work=$GL_DIR/$block
  rm -rf "$work"
  mkdir -p "$work"
  if [ ! -f "$netlist" ]; then
    echo "FAIL gl $block: no routed netlist (run make pnr PNR_BLOCKS=$block)"
    status=1
    continue
  fi
  if [ "$newest_rtl" -nt "$netlist" ]; then
    echo "FAIL gl $block: the routed netlist is older than $newest_rtl"
    status=1
    continue
  fi

  # Reset from unknown state, in Icarus
  # Every flop and macro line starts unknown, the inputs other than the
  # clocks and resets are held at 0, and every output must be known from the
  # first falling clock edge after reset on, except that a data output of
  # data_outputs.txt may stay unknown while its valid output is known and 0
  "$PYTHON" "$here/reset_bench.py" --netlist "$netlist" --block "$block" --clock "$clock" \
    --output "$work/tb_gl_reset.sv" --data-outputs "$here/data_outputs.txt" > "$work/bench.log" 2>&1 ||
    { echo "FAIL gl $block: no reset testbench (see $work/bench.log)"; status=1; continue; }
  if ! (ulimit -v $((GL_MEMORY_GB * 1048576)) &&
    "$IVERILOG" -g2012 -o "$work/reset.vvp" -s tb_gl_reset "${cell_models[@]}" "$netlist" \
      "${regfiles[@]}" "$here/bf_regfile_model.sv" "$work/tb_gl_reset.sv") > "$work/reset_compile.log" 2>&1; then
    echo "FAIL gl $block: reset testbench compile within $GL_MEMORY_GB GB (see $work/reset_compile.log)"
    status=1
    continue
  fi
  "$VVP" -n "$work/reset.vvp" > "$work/reset.log" 2>&1
  grep -E '^(PASS|FAIL) ' "$work/reset.log"
  if ! grep -q "^PASS gl $block reset$" "$work/reset.log" || grep -q '^FAIL' "$work/reset.log"; then
    grep -q '^FAIL' "$work/reset.log" || echo "FAIL gl $block reset: no result (see $work/reset.log)"
    status=1
  fi

  # Unit tests on the netlist, in Verilator
  missing=$(for cell in $seq_cells; do
    grep -qE "^ *$cell " "$netlist" && ! grep -qx "$cell" <<< "$seq_modelled" && echo "$cell"
  done)
  if [ -n "$missing" ]; then
    echo "FAIL gl $block: no Verilator model of $(echo $missing)"
    status=1
    continue
  fi
  tests=$(echo "$units" | awk -v block="$block" '$1 == block {print $2}')
  if [ -z "$tests" ]; then
    echo "gl $block: no unit testbench of its module"
  fi
  for test in $tests; do
    unit_row=$(echo "$units" | awk -v block="$block" -v test="$test" '$1 == block && $2 == test')
    module=$(echo "$unit_row" | awk '{print $3}')
    params=$(echo "$unit_row" | awk '{print $4}')
    overrides=$(echo "$unit_row" | awk '{$1 = $2 = $3 = $4 = ""; print}')
    build=$work/$test
    mkdir -p "$build"

    expand_list "$root/dv/unit/$test/$test.f" > "$build/rtl.f"
    source_file=$(grep -v '^+' "$build/rtl.f" | while read -r file; do
      grep -lE "^module $module\b" "$root/$file" 2> /dev/null
    done | head -1)
    [ -n "$source_file" ] || { echo "FAIL gl $block $test: no source of $module"; status=1; continue; }
    netlist_files "$build" "${source_file#"$root"/}" "$module" ||
      { echo "FAIL gl $block $test: bind filter (see $build/binds.log)"; status=1; continue; }
    "$PYTHON" "$here/netlist_wrapper.py" --netlist "$netlist" --block "$block" --source "$source_file" \
      --module "$module" --params "$params" --output "$build/wrapper.sv" > "$build/wrapper.log" 2>&1 ||
      { echo "FAIL gl $block $test: no wrapper (see $build/wrapper.log)"; status=1; continue; }

    # A checker bound outside the module that reaches into its instance fails
    # the first build. Its binds are left out and the build is tried once more.
    left_out=""
    if ! build_test "$build" $overrides; then
      cp "$build/build.log" "$build/build-first.log"
      checker_files=$(sed -n "s/^%Error: \([^:]*\):[0-9]*:[0-9]*: Can't find definition of .* in dotted.*/\1/p" \
        "$build/build.log" | sort -u | grep -e "^$root/rtl/chk/" -e "^$build/binds/")
      # shellcheck disable=SC2086
      left_out=$([ -z "$checker_files" ] || sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $checker_files | sort -u)
      # shellcheck disable=SC2086
      if [ -z "$left_out" ] || ! netlist_files "$build" "${source_file#"$root"/}" "$module" $left_out ||
        ! build_test "$build" $overrides; then
        echo "FAIL gl $block $test: build (see $build/build.log)"
        status=1
        continue
      fi
      left_out=", checkers left out: $(echo $left_out)"
    fi

    # Test vectors, where the unit test has a generator, as make test writes them
    if [ -f "$root/dv/unit/$test/gen.py" ] &&
      ! "$PYTHON" "$root/dv/unit/$test/gen.py" "$build" > "$build/gen.log" 2>&1; then
      echo "FAIL gl $block $test: vector generator (see $build/gen.log)"
      status=1
      continue
    fi
    (cd "$build" && ./obj/Vtb +verilator+rand+reset+2 +verilator+seed+1 > run.log 2>&1)
    rc=$?
    grep -E '^(PASS|FAIL) ' "$build/run.log" | sed "s/^/gl $block: /"
    instances=$(sed -n 's/^gl netlist instance //p' "$build/run.log" | wc -l)
    if [ $rc -ne 0 ] || ! grep -q "^PASS $test$" "$build/run.log"; then
      echo "FAIL gl $block $test: unit test on the netlist (see $build/run.log)"
      status=1
    elif [ "$instances" -eq 0 ]; then
      echo "FAIL gl $block $test: the testbench used no instance of the netlist"
      status=1
    else
      echo "PASS gl $block $test ($instances netlist instances$left_out)"
    fi
  done
  passed=$((passed + 1))
done

[ $status -eq 0 ] || exit 1
echo "PASS gl $passed blocks"
