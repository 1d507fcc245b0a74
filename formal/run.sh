#!/usr/bin/env bash
# Proofs of formal/, their planted bugs, and the same properties as SVA in Verilator
set -u
cd "$(dirname "$0")/.."

build="${BUILD:-build}/formal"
mkdir -p "$build"
status=0

for tool in sby yosys yosys-abc bitwuzla yices-smt2 verilator; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL formal: $tool not found"
    exit 1
  fi
done

# Every task must end in PASS
proof() {
  local name=$1 task=$2
  local dir="$build/${name}_${task}"
  local start
  start=$(date +%s)
  sby -f "formal/$name.sby" -d "$dir" "$task" > "$dir.log" 2>&1
  if grep -q "DONE (PASS, rc=0)" "$dir.log"; then
    echo "PASS $name $task ($(($(date +%s) - start)) s)"
  else
    echo "FAIL $name $task: see $dir.log"
    status=1
  fi
}

# Deliberate test bugs, each applied to a copy. The run must end in FAIL, so
# an error or a time-out does not count as caught.
planted() {
  local name=$1 task=$2 file=$3 old=$4 new=$5 label=$6
  local dir="$build/planted_$label"
  mkdir -p "$dir"
  cp "$file" "$dir/"
  local copy
  copy="$dir/$(basename "$file")"
  if ! grep -qF -- "$old" "$copy"; then
    echo "FAIL planted $label: line not found"
    status=1
    return
  fi
  OLD="$old" NEW="$new" perl -0pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$copy"
  sed "s#^$file\$#$copy#" "formal/$name.sby" > "$dir/$name.sby"
  sby -f "$dir/$name.sby" -d "$dir/run" "$task" > "$dir/run.log" 2>&1
  if grep -q "DONE (FAIL, rc=2)" "$dir/run.log"; then
    echo "PASS planted $label caught"
  else
    echo "FAIL planted $label: not caught, see $dir/run.log"
    status=1
  fi
}

# Unit tests with the SVA forms of the proof properties bound in
sva() {
  local test=$1
  local dir="$build/sva_$test"
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
    -O2 -CFLAGS -O1 --Mdir "$dir" -f "dv/unit/$test/$test.f" -f rtl/chk/formal_sva.f \
    --top-module "tb_$test" -o Vtb > "$dir/build.log" 2>&1; then
    echo "FAIL sva $test: build, see $dir/build.log"
    status=1
    return
  fi
  if (cd "$dir" && ./Vtb +verilator+rand+reset+2 +verilator+seed+1 > run.log 2>&1) &&
    grep -q "^PASS $test\$" "$dir/run.log" && ! grep -q "%Error" "$dir/run.log"; then
    echo "PASS sva $test"
  else
    echo "FAIL sva $test: see $dir/run.log"
    status=1
  fi
}

proof bf_qm_refcount prove
proof bf_qm_refcount time
proof bf_qm_refcount cover
proof bf_qm_refcount bmc
proof bf_buf_alloc prove
proof bf_buf_alloc bmc
proof bf_buf_alloc small
proof bf_buf_alloc cover
proof bf_frer prove
proof bf_frer bmc
proof bf_frer cover
proof bf_gate_engine prove
proof bf_gate_engine bmc
proof bf_gate_engine cover

planted bf_qm_refcount bmc rtl/qm/bf_qm_refcount.sv \
  "(last_write_valid && last_write_head == stage_update.head) ?" \
  "1'b0 ?" no_count_forwarding
planted bf_qm_refcount bmc rtl/qm/bf_qm_refcount.sv \
  "merged_valid[2] = reader_take && !reader_into_set && !reader_into_release;" \
  "merged_valid[2] = reader_take && !reader_into_set;" reader_merged_twice
planted bf_buf_alloc small rtl/buf/bf_buf_alloc.sv \
  "splice_target = !pop_list;" \
  "splice_target = pop_list;" splice_on_popped_list
planted bf_buf_alloc small rtl/buf/bf_buf_alloc.sv \
  "pop_in_flight[list] <= popped && list_count[list] > (CellW + 1)'(1);" \
  "pop_in_flight[list] <= 1'b0;" no_pop_wait
planted bf_gate_engine bmc rtl/sched/bf_gate_executor.sv \
  "!change_hit && !step_now && order_ge(" \
  "!change_hit && !step_now && change_order.low_ge || 1'b0 && order_ge(" swap_on_low_word
planted bf_gate_engine bmc rtl/sched/bf_gate_executor.sv \
  "change_order_valid <= pending && time_valid && !step_now && !change_hit;" \
  "change_order_valid <= pending && !step_now && !change_hit;" swap_before_time_known
planted bf_gate_engine bmc rtl/sched/bf_gate_executor.sv \
  "change_order_valid <= pending && time_valid && !step_now && !change_hit;" \
  "change_order_valid <= pending && time_valid && !step_now && !change_hit && !hold_hit;" \
  swap_late_at_hold

planted bf_frer bmc rtl/frer/bf_frer.sv \
  "if (write_rec_enable && (write_addr == lookup_addr)) begin" \
  "if (1'b0) begin" no_write_forwarding
planted bf_frer bmc rtl/frer/bf_frer.sv \
  "(decide_behind && decide_rec.history[decide_back])" \
  "(decide_behind && 1'b0)" late_copy_unchecked

sva qm_refcount
sva qm_queues
sva buf_path
sva frer_recovery
sva sched_gate

if [ "$status" -eq 0 ]; then
  echo "PASS formal"
else
  echo "FAIL formal"
fi
exit "$status"
