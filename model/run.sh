#!/usr/bin/env bash
# Murphi models of the cell ownership protocol and the merge sublayer

set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build="$root/build/model"
rumur="${RUMUR:-rumur}"
cc="${CC:-cc}"
limit="${MODEL_TIME_LIMIT:-300}"
failed=0

mkdir -p "$build"
if ! command -v "$rumur" > /dev/null; then
  echo "FAIL model: $rumur not found (apt package rumur)"
  exit 1
fi

# run NAME SOURCE DEADLOCK EXPECT [SED-EDIT...]
# EXPECT is "pass", or a pattern for the messages a planted bug may trigger.
run() {
  local name=$1 source=$2 deadlock=$3 expect=$4
  shift 4
  local model="$build/$name.m" log="$build/$name.log"
  cp "$root/model/$source" "$model"
  local edit
  for edit in "$@"; do
    sed -i "$edit" "$model"
  done
  if [ "$#" -gt 0 ] && cmp -s "$root/model/$source" "$model"; then
    echo "FAIL $name: edit did not apply"
    failed=1
    return
  fi
  # planted bugs run on one thread, so the trace is a shortest one and repeats
  local threads=0
  [ "$expect" = pass ] || threads=1
  if ! "$rumur" --quiet --deadlock-detection "$deadlock" --pack-state off --threads "$threads" \
      --colour off "$model" --output "$build/$name.c" > "$build/$name.rumur.log" 2>&1 ||
     ! "$cc" -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
    echo "FAIL $name: build (see $build/$name.rumur.log and $build/$name.cc.log)"
    failed=1
    return
  fi

  local start end status
  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$log" 2>&1
  status=$?
  end=$(date +%s)
  local summary
  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in' "$log" | tail -1 | sed 's/^[[:space:]]*//')
  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: no result within $limit s"
    failed=1
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$log" && [ -n "$summary" ]; then
      echo "PASS $name: $summary (wall $((end - start)) s)"
    else
      echo "FAIL $name: $(grep -m1 -E 'failed|read of|deadlock|error' "$log" | sed 's/^[[:space:]]*//')"
      failed=1
    fi
  else
    if [ "$status" -ne 0 ] && grep -qE "$expect" "$log"; then
      echo "PASS $name: caught, $(grep -m1 -oE "$expect" "$log") ($(grep -c '^Rule' "$log") steps)"
    else
      echo "FAIL $name: planted bug not caught with \"$expect\""
      failed=1
    fi
  fi
}

small=('s/^  TX_RESET     : true;/  TX_RESET     : false;/'
       's/^  PORT_DEPTH   : 2;/  PORT_DEPTH   : 1;/'
       's/^  DESC_DEPTH   : 2;/  DESC_DEPTH   : 1;/')

# product models
run cell_ownership cell_ownership.m off pass
# Context 1 starts only a first frame, and context 0 writes the others. A bad
# frame never ends without a write here, which the two-frame run covers.
run cell_three_frames cell_ownership.m off pass "${small[@]}" 's/^  FRAMES       : 2;/  FRAMES       : 3;/' \
  's/      w\[i\].desc_count < DESC_DEPTH \& frames_left > 0;/      w[i].desc_count < DESC_DEPTH \& frames_left > 0 \& (i = 0 | frames_left = FRAMES);/' \
  's/    return w\[i\].busy \& w\[i\].written = 0;/    return false;/'
run merge_sublayer merge_sublayer.m stuck pass

# deliberate test bugs, each on a copy, each must be caught
run bug_splice_on_popped_tail cell_ownership.m off 'free list holds exactly the free cells' "${small[@]}" \
  's/list_empty_now := empty_now | popping_last;/list_empty_now := empty_now;/'
run bug_no_count_forwarding cell_ownership.m off 'no frame is left when traffic has stopped|count update uses a count that was never set|reference count below zero' "${small[@]}" \
  's/if lw_valid & lw_head = s2.head then/if false then/'
run bug_no_write_stage_forwarding cell_ownership.m off 'no frame is left when traffic has stopped|count update uses a count that was never set|reference count below zero' "${small[@]}" \
  's/if s3_valid & s3_head = s2.head then/if false then/'
run bug_no_writer_reference cell_ownership.m off 'frame freed while still referenced|reference count below zero' "${small[@]}" \
  's/admit_update.value := copies + 1;/admit_update.value := copies;/'
run bug_drop_keeps_cell cell_ownership.m off 'free list holds exactly the free cells|each frame cell belongs to a live frame|no frame is left when traffic has stopped' "${small[@]}" \
  's/    status\[h\].length := 1;/    status[h].length := 0;/'
run bug_read_ahead_of_progress cell_ownership.m off 'reader reads' "${small[@]}" \
  's/r\[i\].index < cells_ready(r\[i\].head, r\[i\].source) &/r[i].index <= cells_ready(r[i].head, r[i].source) \& r[i].index < FRAME_CELLS \&/'
run bug_frag_count_stuck merge_sublayer.m stuck 'receive error on a clean link' \
  's/cur_frag := (cur_frag + 1) % 4;/cur_frag := cur_frag;/'
run bug_fragment_before_verify merge_sublayer.m stuck 'fragments only while preemption is verified|before this receiver answered a verify' \
  's/(k < length -> (verify = VERIFIED \& express_waiting()))/(k < length -> express_waiting())/' \
  's/    if verify = VERIFIED then/    if true then/'
run bug_no_verify_timer merge_sublayer.m stuck 'deadlock' \
  's/^  verify = WAIT_FOR_RESPONSE \& !verify_on_link() \& !respond_due \& !respond_on_link$/  false/'

exit $failed
