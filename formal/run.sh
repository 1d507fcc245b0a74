#!/usr/bin/env bash
# Proofs of formal/, their planted bugs, and the same properties as SVA in Verilator
set -u
cd "$(dirname "$0")/.."

build="${BUILD:-build}/formal"
jobs="${FORMAL_JOBS:-4}"
mkdir -p "$build"
rm -f "$build"/result.*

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
    return
  fi
  OLD="$old" NEW="$new" perl -0pi -e 's/\Q$ENV{OLD}\E/$ENV{NEW}/' "$copy"
  sed "s#^$file\$#$copy#" "formal/$name.sby" > "$dir/$name.sby"
  sby -f "$dir/$name.sby" -d "$dir/run" "$task" > "$dir/run.log" 2>&1
  if grep -q "DONE (FAIL, rc=2)" "$dir/run.log"; then
    echo "PASS planted $label caught"
  else
    echo "FAIL planted $label: not caught, see $dir/run.log"
  fi
}

# Unit tests with the SVA forms of the proof properties bound in. They link
# the prebuilt run-time library of make when FORMAL_VLIB names it.
vlib=()
if [ -n "${FORMAL_VLIB:-}" ]; then
  vlib=(-MAKEFLAGS VM_GLOBAL_FAST= -MAKEFLAGS VM_GLOBAL_SLOW= -LDFLAGS "$FORMAL_VLIB")
fi

sva() {
  local test=$1
  local dir="$build/sva_$test"
  mkdir -p "$dir"
  if ! verilator --binary --build-jobs 1 "${vlib[@]}" --timing --assert -Wall -Wno-fatal \
    --x-assign unique --x-initial unique -O2 -CFLAGS -O1 --Mdir "$dir" -f "dv/unit/$test/$test.f" -f rtl/chk/formal_sva.f \
    --top-module "tb_$test" -o Vtb > "$dir/build.log" 2>&1; then
    echo "FAIL sva $test: build, see $dir/build.log"
    return
  fi
  if (cd "$dir" && ./Vtb +verilator+rand+reset+2 +verilator+seed+1 > run.log 2>&1) &&
    grep -q "^PASS $test\$" "$dir/run.log" && ! grep -q "%Error" "$dir/run.log"; then
    echo "PASS sva $test"
  else
    echo "FAIL sva $test: see $dir/run.log"
  fi
}

# Runs one check in the background, at most FORMAL_JOBS at a time, with
# its result line kept in start order
count=0
start() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  count=$((count + 1))
  "$@" > "$build/result.$(printf %03d $count)" 2>&1 &
}

# The longest tasks go first
start proof bf_buf_alloc prove
start proof bf_frer bmc
start proof bf_qm_order bmc
start proof bf_qm_refcount time
start sva buf_path
start sva frer_recovery
start sva sched_gate
start sva qm_refcount
start sva qm_queues
start proof bf_qm_refcount bmc
start proof bf_qm_refcount prove
start proof bf_qm_refcount cover
start proof bf_buf_alloc bmc
start proof bf_buf_alloc small
start proof bf_buf_alloc cover
start proof bf_frer prove
start proof bf_frer cover
start proof bf_gate_engine prove
start proof bf_gate_engine bmc
start proof bf_gate_engine cover
start proof bf_qm_order cover

start planted bf_qm_refcount bmc rtl/qm/bf_qm_refcount.sv \
  "if (modify_valid && modify_update.head == pop_head) begin" \
  "if (1'b0) begin" no_count_forwarding
start planted bf_qm_refcount bmc rtl/qm/bf_qm_refcount.sv \
  "end else if (write_valid && write_head == pop_head) begin" \
  "end else if (1'b0) begin" no_written_count_forwarding
start planted bf_qm_refcount bmc rtl/qm/bf_qm_refcount.sv \
  "merged_valid[2] = reader_take && !reader_into_set && !reader_into_release;" \
  "merged_valid[2] = reader_take && !reader_into_set;" reader_merged_twice
start planted bf_buf_alloc small rtl/buf/bf_buf_alloc.sv \
  "splice_target = !pop_list;" \
  "splice_target = pop_list;" splice_on_popped_list
start planted bf_buf_alloc small rtl/buf/bf_buf_alloc.sv \
  "pop_in_flight[list] <= popped && list_count[list] > (CellW + 1)'(1);" \
  "pop_in_flight[list] <= 1'b0;" no_pop_wait
start planted bf_gate_engine bmc rtl/sched/bf_gate_executor.sv \
  "!change_hit && !step_now && order_ge(" \
  "!change_hit && !step_now && change_order.low_ge || 1'b0 && order_ge(" swap_on_low_word
start planted bf_gate_engine bmc rtl/sched/bf_gate_executor.sv \
  "change_order_valid <= pending && time_valid && !step_now && !change_hit;" \
  "change_order_valid <= pending && !step_now && !change_hit;" swap_before_time_known
start planted bf_gate_engine bmc rtl/sched/bf_gate_executor.sv \
  "change_order_valid <= pending && time_valid && !step_now && !change_hit;" \
  "change_order_valid <= pending && time_valid && !step_now && !change_hit && !hold_hit;" \
  swap_late_at_hold

start planted bf_qm_order bmc rtl/qm/bf_qm_slice.sv \
  "(last_link_valid && last_link_addr == fetch_index) ?" \
  "1'b0 ?" no_link_forwarding
start planted bf_qm_order bmc rtl/qm/bf_qm_slice.sv \
  "!fetching[c] && (list_count[c] == '0);" \
  "!fetching[c];" bypass_past_list
start planted bf_frer bmc rtl/frer/bf_frer.sv \
  "if (write_rec_enable && (write_addr == lookup_addr)) begin" \
  "if (1'b0) begin" no_write_forwarding
start planted bf_frer bmc rtl/frer/bf_frer.sv \
  "(decide_behind && decide_rec.history[decide_back])" \
  "(decide_behind && 1'b0)" late_copy_unchecked


wait

status=0
for result in "$build"/result.*; do
  cat "$result"
  if ! grep -q '^PASS' "$result" || grep -q '^FAIL' "$result"; then
    status=1
  fi
done
if [ "$status" -eq 0 ]; then
  echo "PASS formal"
else
  echo "FAIL formal"
fi
exit "$status"
