-- Cell ownership in bf_buf and bf_qm, one clock cycle per round of phases

const
  CELLS        : 4;
  -- the unit steps are written out for two writers and two readers
  WRITERS      : 2;
  READERS      : 2;
  FRAME_CELLS  : 2;
  PORT_DEPTH   : 2;
  DESC_DEPTH   : 2;
  COUNT_DEPTH  : 2;
  SPLICE_DEPTH : 3;
  MAX_COUNT    : READERS + 1;
  TX_RESET     : true;
  FRAMES       : 2;
  DRAIN_LIMIT  : 16;

  -- readers, then writers, then admission with the clock edge
  PHASE_WRITER : 1;
  PHASE_CLOCK  : 2;

type
  cell_t   : 0..CELLS-1;
  ncell_t  : 0..CELLS;
  writer_t : 0..WRITERS-1;
  reader_t : 0..READERS-1;
  index_t  : 0..FRAME_CELLS-1;
  length_t : 0..FRAME_CELLS;
  count_t  : 0..MAX_COUNT;
  change_t : -(READERS+WRITERS)..MAX_COUNT;
  mask_t   : 0..3;
  phase_t  : 0..PHASE_CLOCK;
  owner_t  : enum { UNUSED, FREE, HELD, FRAME };
  reader_action_t : enum { READER_IDLE, READER_START, READER_DISCARD, READER_READ,
                           READER_END, READER_ABORT };
  writer_action_t : enum { WRITER_IDLE, WRITER_START, WRITER_MORE, WRITER_LAST_GOOD,
                           WRITER_LAST_BAD, WRITER_DROP };

  -- frame and index are the payload, so a read can be checked against the write
  word_t : record
    frame : cell_t;
    index : index_t;
    next  : cell_t;
  end;

  status_t : record
    length : length_t;
    tail   : cell_t;
    good   : boolean;
  end;

  update_t : record
    head  : cell_t;
    set   : boolean;
    value : change_t;
  end;

  entry_t : record
    head   : cell_t;
    source : writer_t;
  end;

  writer_s : record
    busy         : boolean;
    head         : cell_t;
    cur          : cell_t;
    prev         : cell_t;
    written      : length_t;
    spare        : cell_t;
    owed         : boolean;
    release      : boolean;
    release_head : cell_t;
    desc_count   : 0..DESC_DEPTH;
    desc         : array[0..DESC_DEPTH-1] of cell_t;
  end;

  reader_s : record
    active      : boolean;
    head        : cell_t;
    source      : writer_t;
    cur         : cell_t;
    index       : length_t;
    dec         : boolean;
    dec_head    : cell_t;
    queue_count : 0..PORT_DEPTH;
    queue       : array[0..PORT_DEPTH-1] of entry_t;
  end;

var
  phase : phase_t;
  frames_left : 0..FRAMES;
  drain_cycles : 0..DRAIN_LIMIT;

  -- ghost ownership
  owner    : array[cell_t] of owner_t;
  frame_of : array[cell_t] of cell_t;
  index_of : array[cell_t] of index_t;
  held_by  : array[cell_t] of writer_t;

  -- RAMs
  word   : array[cell_t] of word_t;
  link   : array[cell_t] of cell_t;
  status : array[cell_t] of status_t;
  count  : array[cell_t] of count_t;

  -- allocator and free list
  never_used   : ncell_t;
  free_empty   : boolean;
  free_head    : cell_t;
  free_tail    : cell_t;
  pop_pending  : boolean;
  pop_data     : cell_t;
  splice_count : 0..SPLICE_DEPTH;
  splice_queue : array[0..SPLICE_DEPTH-1] of cell_t;

  -- reference count queue and read-modify-write pipeline
  cq_count : 0..COUNT_DEPTH;
  cq       : array[0..COUNT_DEPTH-1] of update_t;
  s1_valid : boolean;
  s1       : update_t;
  s2_valid : boolean;
  s2       : update_t;
  s2_read  : count_t;
  s3_valid : boolean;
  s3_head  : cell_t;
  s3_value : count_t;
  lw_valid : boolean;
  lw_head  : cell_t;
  lw_value : count_t;

  -- admission results waiting for the clock edge
  admit_update_valid : boolean;
  admit_update       : update_t;
  admit_free_valid   : boolean;
  admit_free         : cell_t;

  w : array[writer_t] of writer_s;
  r : array[reader_t] of reader_s;


-- progress and status as an egress reader sees them

function ended(h : cell_t; source : writer_t) : boolean;
begin
  return !(w[source].busy & w[source].head = h);
end;

function cells_ready(h : cell_t; source : writer_t) : length_t;
begin
  if ended(h, source) then
    return status[h].length;
  else
    return w[source].written;
  end;
end;

function live_head(h : cell_t) : boolean;
begin
  return owner[h] = FRAME & frame_of[h] = h & index_of[h] = 0;
end;

-- any holder of a reference or a pending action on frame h
function referenced(h : cell_t) : boolean;
begin
  for i : writer_t do
    if w[i].busy & w[i].head = h then return true; end;
    if w[i].release & w[i].release_head = h then return true; end;
    for d := 0 to DESC_DEPTH-1 do
      if d < w[i].desc_count & w[i].desc[d] = h then return true; end;
    end;
  end;
  for i : reader_t do
    if r[i].active & r[i].head = h then return true; end;
    if r[i].dec & r[i].dec_head = h then return true; end;
    for q := 0 to PORT_DEPTH-1 do
      if q < r[i].queue_count & r[i].queue[q].head = h then return true; end;
    end;
  end;
  for q := 0 to COUNT_DEPTH-1 do
    if q < cq_count & cq[q].head = h then return true; end;
  end;
  if s1_valid & s1.head = h then return true; end;
  if s2_valid & s2.head = h then return true; end;
  if s3_valid & s3_head = h then return true; end;
  return false;
end;

function in_splice_queue(h : cell_t) : boolean;
begin
  for q := 0 to SPLICE_DEPTH-1 do
    if q < splice_count & splice_queue[q] = h then return true; end;
  end;
  return false;
end;

procedure push_splice(h : cell_t);
begin
  assert splice_count < SPLICE_DEPTH "splice queue overflow";
  assert !in_splice_queue(h) "frame freed twice";
  assert live_head(h) "free of a frame that is not live";
  splice_queue[splice_count] := h;
  splice_count := splice_count + 1;
end;

procedure writer_clear(i : writer_t);
begin
  w[i].busy := false;
  undefine w[i].head;
  undefine w[i].cur;
  undefine w[i].prev;
  undefine w[i].written;
  w[i].owed := false;
end;

procedure reader_clear(i : reader_t);
begin
  r[i].active := false;
  undefine r[i].head;
  undefine r[i].source;
  undefine r[i].cur;
  undefine r[i].index;
end;

procedure reader_pop(i : reader_t);
begin
  for q := 0 to PORT_DEPTH-1 do
    if q + 1 < r[i].queue_count then
      r[i].queue[q] := r[i].queue[q+1];
    end;
  end;
  r[i].queue_count := r[i].queue_count - 1;
  undefine r[i].queue[r[i].queue_count];
end;

procedure reader_release(i : reader_t; h : cell_t);
begin
  assert !r[i].dec "reader update register busy";
  r[i].dec := true;
  r[i].dec_head := h;
end;

-- cell n of the writer's frame goes to the cell RAM, and the link of cell n-1 to the link RAM
procedure write_cell(i : writer_t);
var c : cell_t;
begin
  c := w[i].cur;
  assert owner[c] = FRAME & frame_of[c] = w[i].head & index_of[c] = w[i].written
    "writer writes a cell it does not own";
  assert isundefined(word[c].frame) "cell written twice";
  word[c].frame := w[i].head;
  word[c].index := w[i].written;
  if isundefined(w[i].spare) then
    undefine word[c].next;
  else
    word[c].next := w[i].spare;
  end;
  if w[i].written > 0 then
    assert isundefined(link[w[i].prev]) "link written twice";
    link[w[i].prev] := c;
  end;
  w[i].written := w[i].written + 1;
end;


-- egress readers

function can_start(i : reader_t) : boolean;
begin
  return !r[i].active & r[i].queue_count > 0 &
    (ended(r[i].queue[0].head, r[i].queue[0].source)
       ->  status[r[i].queue[0].head].good)
    & cells_ready(r[i].queue[0].head, r[i].queue[0].source) > 0;
end;

function can_discard(i : reader_t) : boolean;
begin
  return !r[i].active & r[i].queue_count > 0 & !r[i].dec &
    ((ended(r[i].queue[0].head, r[i].queue[0].source)
       & !status[r[i].queue[0].head].good) | TX_RESET);
end;

function can_read(i : reader_t) : boolean;
begin
  return r[i].active &
    r[i].index < cells_ready(r[i].head, r[i].source) &
    !(ended(r[i].head, r[i].source) & r[i].index + 1 = status[r[i].head].length & r[i].dec);
end;

function can_end(i : reader_t) : boolean;
begin
  return r[i].active & !r[i].dec &
    ended(r[i].head, r[i].source) & r[i].index = status[r[i].head].length;
end;

-- once traffic has stopped every unit acts whenever it can
function stopped() : boolean;
begin
  return frames_left = 0 & forall i : writer_t do !w[i].busy end;
end;

function can_abort(i : reader_t) : boolean;
begin
  return TX_RESET & r[i].active & !r[i].dec;
end;

function reader_may(i : reader_t; a : reader_action_t) : boolean;
begin
  switch a
  case READER_IDLE:
    return !(stopped() & (can_start(i) | can_discard(i) | can_read(i) | can_end(i)));
  case READER_START:   return can_start(i);
  case READER_DISCARD: return can_discard(i);
  case READER_READ:    return can_read(i);
  case READER_END:     return can_end(i);
  case READER_ABORT:   return can_abort(i);
  end;
end;

procedure reader_step(i : reader_t; a : reader_action_t);
var c : cell_t;
begin
  switch a
  case READER_IDLE:

  case READER_START:
    r[i].active := true;
    r[i].head := r[i].queue[0].head;
    r[i].source := r[i].queue[0].source;
    r[i].cur := r[i].head;
    r[i].index := 0;
    reader_pop(i);

  -- bad frames, and every queued copy while the port is in transmit reset
  case READER_DISCARD:
    reader_release(i, r[i].queue[0].head);
    reader_pop(i);

  case READER_READ:
    c := r[i].cur;
    assert owner[c] = FRAME & frame_of[c] = r[i].head & index_of[c] = r[i].index
      "reader reads a cell its frame does not own";
    assert !isundefined(word[c].frame) "reader reads a cell that was not written";
    assert word[c].frame = r[i].head & word[c].index = r[i].index
      "reader reads data other than its frame's cell";
    if ended(r[i].head, r[i].source) & r[i].index + 1 = status[r[i].head].length then
      reader_release(i, r[i].head);
      reader_clear(i);
    else
      r[i].cur := word[c].next;
      r[i].index := r[i].index + 1;
    end;

  -- the frame ended after its last cell had been read
  case READER_END:
    reader_release(i, r[i].head);
    reader_clear(i);

  case READER_ABORT:
    reader_release(i, r[i].head);
    reader_clear(i);
  end;
end;

-- the readers share no state, so both act in one rule
ruleset a0 : reader_action_t; a1 : reader_action_t do
  rule "readers"
    phase = 0 & reader_may(0, a0) & reader_may(1, a1)
  ==>
  begin
    reader_step(0, a0);
    reader_step(1, a1);
    phase := PHASE_WRITER;
  end;
end;


-- receive contexts

function writer_may(i : writer_t; a : writer_action_t) : boolean;
begin
  switch a
  case WRITER_IDLE:
    return true;
  case WRITER_START:
    return !w[i].busy & !w[i].release & !isundefined(w[i].spare) &
      w[i].desc_count < DESC_DEPTH & frames_left > 0;
  case WRITER_MORE:
    return w[i].busy & w[i].written + 1 < FRAME_CELLS & !isundefined(w[i].spare);
  case WRITER_LAST_GOOD, WRITER_LAST_BAD:
    return w[i].busy;
  case WRITER_DROP:
    return w[i].busy & w[i].written = 0;
  end;
end;

procedure writer_step(i : writer_t; a : writer_action_t);
var h : cell_t; n : cell_t;
begin
  switch a
  case WRITER_IDLE:

  -- the header record enters the pipeline with the start of the frame
  case WRITER_START:
    frames_left := frames_left - 1;
    h := w[i].spare;
    assert owner[h] = HELD & held_by[h] = i "writer starts on a cell it does not hold";
    owner[h] := FRAME;
    frame_of[h] := h;
    index_of[h] := 0;
    undefine held_by[h];
    undefine w[i].spare;
    w[i].busy := true;
    w[i].head := h;
    w[i].cur := h;
    w[i].written := 0;
    w[i].owed := false;
    w[i].desc[w[i].desc_count] := h;
    w[i].desc_count := w[i].desc_count + 1;

  case WRITER_MORE:
    write_cell(i);
    n := w[i].spare;
    assert owner[n] = HELD & held_by[n] = i "writer links a cell it does not hold";
    owner[n] := FRAME;
    frame_of[n] := w[i].head;
    index_of[n] := w[i].written;
    undefine held_by[n];
    w[i].prev := w[i].cur;
    w[i].cur := n;
    undefine w[i].spare;

  -- a missing spare cell at this point is the truncation case
  case WRITER_LAST_GOOD, WRITER_LAST_BAD:
    write_cell(i);
    h := w[i].head;
    status[h].length := w[i].written;
    status[h].tail := w[i].cur;
    status[h].good := (a = WRITER_LAST_GOOD);
    if w[i].owed then
      w[i].release := true;
      w[i].release_head := h;
    end;
    writer_clear(i);

  -- a bad frame that ended in its first cell retires without a write
  case WRITER_DROP:
    h := w[i].head;
    status[h].length := 1;
    status[h].tail := w[i].cur;
    status[h].good := false;
    if w[i].owed then
      w[i].release := true;
      w[i].release_head := h;
    end;
    writer_clear(i);
  end;
end;

-- the contexts share only the frame budget
ruleset a0 : writer_action_t; a1 : writer_action_t do
  rule "writers"
    phase = PHASE_WRITER & writer_may(0, a0) & writer_may(1, a1) &
    !(a0 = WRITER_START & a1 = WRITER_START & frames_left < 2)
  ==>
  begin
    writer_step(0, a0);
    writer_step(1, a1);
    phase := PHASE_CLOCK;
  end;
end;


-- admission stage

function admits(m : mask_t; p : reader_t) : boolean;
var bits : mask_t;
begin
  bits := m;
  for k := 1 to p do bits := bits / 2; end;
  return bits % 2 = 1;
end;

function admission_may_idle() : boolean;
begin
  return !(stopped() & exists i : writer_t do w[i].desc_count > 0 end);
end;

function admission_may_decide(i : writer_t; m : mask_t) : boolean;
begin
  return w[i].desc_count > 0 &
    forall p : reader_t do
      (admits(m, p) -> r[p].queue_count < PORT_DEPTH)
    end;
end;

procedure admission_decides(i : writer_t; m : mask_t);
var h : cell_t; copies : count_t;
begin
  h := w[i].desc[0];
  copies := 0;
  for p : reader_t do
    if admits(m, p) then
      r[p].queue[r[p].queue_count].head := h;
      r[p].queue[r[p].queue_count].source := i;
      r[p].queue_count := r[p].queue_count + 1;
      copies := copies + 1;
    end;
  end;
  for d := 0 to DESC_DEPTH-1 do
    if d + 1 < w[i].desc_count then
      w[i].desc[d] := w[i].desc[d+1];
    end;
  end;
  w[i].desc_count := w[i].desc_count - 1;
  undefine w[i].desc[w[i].desc_count];

  if ended(h, i) then
    if copies = 0 then
      admit_free_valid := true;
      admit_free := h;
    else
      admit_update_valid := true;
      admit_update.head := h;
      admit_update.set := true;
      admit_update.value := copies;
    end;
  else
    admit_update_valid := true;
    admit_update.head := h;
    admit_update.set := true;
    admit_update.value := copies + 1;
    w[i].owed := true;
  end;
end;


-- clock edge: allocator, splice, count pipeline, count queue

procedure splice_and_pop(grant_valid : boolean; grant : writer_t);
var
  c : cell_t;
  popping_free : boolean;
  popping_last : boolean;
  list_empty_now : boolean;
  empty_now : boolean;
  head_now : cell_t;
  tail_now : cell_t;
  next_empty : boolean;
  next_head : cell_t;
  next_tail : cell_t;
  next_pending : boolean;
  next_data : cell_t;
  h : cell_t;
  t : cell_t;
  walk : cell_t;
begin
  -- registers as they stand in this cycle
  popping_free := false;
  popping_last := false;
  empty_now := free_empty;
  if !empty_now then
    if pop_pending then head_now := pop_data; else head_now := free_head; end;
    tail_now := free_tail;
    next_head := head_now;
    next_tail := tail_now;
  end;
  next_empty := empty_now;
  next_pending := false;

  -- allocation, never-used cells first
  if grant_valid then
    if never_used < CELLS then
      c := never_used;
      never_used := never_used + 1;
      assert owner[c] = UNUSED "counter hands out a used cell";
    else
      assert !empty_now "grant without a free cell";
      c := head_now;
      popping_free := true;
      popping_last := (c = tail_now);
      assert owner[c] = FREE "allocator hands out a cell that is not free";
      if popping_last then
        next_empty := true;
      else
        -- the link RAM returns the old word on a read during a write
        assert !isundefined(link[c]) "free list link read is not valid";
        next_pending := true;
        next_data := link[c];
      end;
      undefine link[c];
    end;
    owner[c] := HELD;
    held_by[c] := grant;
    w[grant].spare := c;
  end;

  -- splice one freed frame, head to tail from frame status
  if splice_count > 0 then
    h := splice_queue[0];
    assert !referenced(h) "frame freed while still referenced";
    t := status[h].tail;
    walk := h;
    for k := 0 to FRAME_CELLS-1 do
      if k < status[h].length then
        assert owner[walk] = FRAME & frame_of[walk] = h & index_of[walk] = k
          "splice chain runs outside its frame";
        owner[walk] := FREE;
        undefine frame_of[walk];
        undefine index_of[walk];
        undefine word[walk];
        if k + 1 < status[h].length then
          walk := link[walk];
        else
          assert walk = t "splice chain does not end at the tail";
        end;
      end;
    end;
    undefine status[h];
    undefine count[h];

    -- a pop of the last free cell in this cycle leaves nothing to link to
    list_empty_now := empty_now | popping_last;
    if list_empty_now then
      next_head := h;
      next_pending := false;
    else
      link[tail_now] := h;
    end;
    next_tail := t;
    next_empty := false;

    for q := 0 to SPLICE_DEPTH-2 do
      if q + 1 < splice_count then
        splice_queue[q] := splice_queue[q+1];
      else
        undefine splice_queue[q];
      end;
    end;
    undefine splice_queue[SPLICE_DEPTH-1];
    splice_count := splice_count - 1;
  end;

  -- free list registers
  free_empty := next_empty;
  if next_empty then
    undefine free_head;
    undefine free_tail;
    pop_pending := false;
    undefine pop_data;
  else
    free_tail := next_tail;
    pop_pending := next_pending;
    if next_pending then
      undefine free_head;
      pop_data := next_data;
    else
      free_head := next_head;
      undefine pop_data;
    end;
  end;
end;

procedure count_pipeline();
var
  base : change_t;
  result : change_t;
  read_data : count_t;
  read_valid : boolean;
begin
  -- stage 1 pop and read, the RAM returns the old word on a read during a write
  read_valid := false;
  if s1_valid & !s1.set & !isundefined(count[s1.head]) then
    read_valid := true;
    read_data := count[s1.head];
  end;

  -- stage 2 modify, from the younger of the two writes that the read missed.
  -- The RTL registers this choice in stage 1 against the same registers.
  if s2_valid then
    assert live_head(s2.head) "count update for a frame that is not live";
    if s2.set then
      result := s2.value;
    else
      if s3_valid & s3_head = s2.head then
        base := s3_value;
      elsif lw_valid & lw_head = s2.head then
        base := lw_value;
      else
        assert !isundefined(s2_read) "count update uses a count that was never set";
        base := s2_read;
      end;
      result := base + s2.value;
    end;
    assert result >= 0 "reference count below zero";
    assert result <= MAX_COUNT "reference count overflow";
  end;

  -- stage 3 write, and the free of a count at zero
  if s3_valid then
    if s3_value = 0 then
      undefine count[s3_head];
      push_splice(s3_head);
    else
      count[s3_head] := s3_value;
    end;
  end;

  -- advance
  lw_valid := s3_valid;
  if s3_valid then
    lw_head := s3_head;
    lw_value := s3_value;
  else
    undefine lw_head;
    undefine lw_value;
  end;
  s3_valid := s2_valid;
  if s2_valid then
    s3_head := s2.head;
    s3_value := result;
  else
    undefine s3_head;
    undefine s3_value;
  end;
  s2_valid := s1_valid;
  if s1_valid then
    s2 := s1;
    if read_valid then s2_read := read_data; else undefine s2_read; end;
  else
    undefine s2;
    undefine s2_read;
  end;
  s1_valid := cq_count > 0;
  if cq_count > 0 then
    s1 := cq[0];
    for q := 0 to COUNT_DEPTH-2 do
      cq[q] := cq[q+1];
    end;
    undefine cq[COUNT_DEPTH-1];
    cq_count := cq_count - 1;
  else
    undefine s1;
  end;
end;

-- same-cycle updates of one head merge into one entry
procedure count_offer(h : cell_t; set : boolean; value : change_t;
                      first_new : 0..COUNT_DEPTH; var accepted : boolean);
begin
  accepted := false;
  for q := 0 to COUNT_DEPTH-1 do
    if !accepted & q >= first_new & q < cq_count then
      if cq[q].head = h then
        assert !set "set merged into an earlier update";
        cq[q].value := cq[q].value + value;
        accepted := true;
      end;
    end;
  end;
  if !accepted & cq_count < COUNT_DEPTH then
    cq[cq_count].head := h;
    cq[cq_count].set := set;
    cq[cq_count].value := value;
    cq_count := cq_count + 1;
    accepted := true;
  end;
end;

procedure count_accept();
var first_new : 0..COUNT_DEPTH; accepted : boolean;
begin
  first_new := cq_count;
  if admit_update_valid then
    count_offer(admit_update.head, true, admit_update.value, first_new, accepted);
    assert accepted "count queue refuses the admission update";
    admit_update_valid := false;
    undefine admit_update;
  end;
  for i : reader_t do
    if r[i].dec then
      count_offer(r[i].dec_head, false, -1, first_new, accepted);
      if accepted then
        r[i].dec := false;
        undefine r[i].dec_head;
      end;
    end;
  end;
  for i : writer_t do
    if w[i].release then
      count_offer(w[i].release_head, false, -1, first_new, accepted);
      if accepted then
        w[i].release := false;
        undefine w[i].release_head;
      end;
    end;
  end;
end;

function frame_cells() : ncell_t;
var n : ncell_t;
begin
  n := 0;
  for c : cell_t do
    if owner[c] = FRAME then n := n + 1; end;
  end;
  return n;
end;

function quiescent() : boolean;
begin
  if splice_count > 0 | cq_count > 0 | s1_valid | s2_valid | s3_valid then return false; end;
  for i : writer_t do
    if w[i].busy | w[i].release | w[i].desc_count > 0 then return false; end;
  end;
  for i : reader_t do
    if r[i].active | r[i].dec | r[i].queue_count > 0 then return false; end;
  end;
  return true;
end;

procedure clock_edge(grant_valid : boolean; grant : writer_t);
begin
  splice_and_pop(grant_valid, grant);
  count_pipeline();
  if admit_free_valid then
    push_splice(admit_free);
    admit_free_valid := false;
    undefine admit_free;
  end;
  count_accept();
  if stopped() & !quiescent() then
    assert drain_cycles < DRAIN_LIMIT "frames are not freed after traffic stops";
    drain_cycles := drain_cycles + 1;
  end;
  phase := 0;
end;

function requesting(i : writer_t) : boolean;
begin
  return isundefined(w[i].spare);
end;

function cell_available() : boolean;
begin
  return never_used < CELLS | !free_empty;
end;

-- the admission stage decides last in the cycle, then the clock edge

ruleset g : writer_t do
  rule "admission idle, clock, allocation granted"
    phase = PHASE_CLOCK & admission_may_idle() & requesting(g) & cell_available()
  ==>
  begin
    clock_edge(true, g);
  end;
end;

rule "admission idle, clock"
  phase = PHASE_CLOCK & admission_may_idle() &
  !(cell_available() & exists g : writer_t do requesting(g) end)
==>
begin
  clock_edge(false, 0);
end;

ruleset i : writer_t; m : mask_t do
  ruleset g : writer_t do
    rule "admission decides, clock, allocation granted"
      phase = PHASE_CLOCK & admission_may_decide(i, m) & requesting(g) & cell_available()
    ==>
    begin
      admission_decides(i, m);
      clock_edge(true, g);
    end;
  end;

  rule "admission decides, clock"
    phase = PHASE_CLOCK & admission_may_decide(i, m) &
    !(cell_available() & exists g : writer_t do requesting(g) end)
  ==>
  begin
    admission_decides(i, m);
    clock_edge(false, 0);
  end;
end;


startstate
begin
  phase := 0;
  frames_left := FRAMES;
  drain_cycles := 0;
  for c : cell_t do
    owner[c] := UNUSED;
    undefine frame_of[c];
    undefine index_of[c];
    undefine held_by[c];
    undefine word[c];
    undefine link[c];
    undefine status[c];
    undefine count[c];
  end;
  never_used := 0;
  free_empty := true;
  undefine free_head;
  undefine free_tail;
  pop_pending := false;
  undefine pop_data;
  splice_count := 0;
  undefine splice_queue;
  cq_count := 0;
  undefine cq;
  s1_valid := false;
  undefine s1;
  s2_valid := false;
  undefine s2;
  undefine s2_read;
  s3_valid := false;
  undefine s3_head;
  undefine s3_value;
  lw_valid := false;
  undefine lw_head;
  undefine lw_value;
  admit_update_valid := false;
  undefine admit_update;
  admit_free_valid := false;
  undefine admit_free;
  for i : writer_t do
    writer_clear(i);
    undefine w[i].spare;
    w[i].release := false;
    undefine w[i].release_head;
    w[i].desc_count := 0;
    undefine w[i].desc;
  end;
  for i : reader_t do
    reader_clear(i);
    r[i].dec := false;
    undefine r[i].dec_head;
    r[i].queue_count := 0;
    undefine r[i].queue;
  end;
end;


-- properties, checked at cycle boundaries

function free_list_matches() : boolean;
var c : cell_t; seen : array[cell_t] of boolean; visited : 0..CELLS; done : boolean;
begin
  for k : cell_t do seen[k] := false; end;
  visited := 0;
  if !free_empty then
    if pop_pending then c := pop_data; else c := free_head; end;
    done := false;
    while !done do
      if seen[c] | owner[c] != FREE then return false; end;
      seen[c] := true;
      visited := visited + 1;
      if c = free_tail then
        done := true;
      else
        if isundefined(link[c]) then return false; end;
        c := link[c];
      end;
    end;
  end;
  for k : cell_t do
    if owner[k] = FREE & !seen[k] then return false; end;
  end;
  return true;
end;

invariant "never-used cells are exactly those above the counter"
  phase = 0 ->
  forall c : cell_t do (c >= never_used) = (owner[c] = UNUSED) end;

invariant "free list holds exactly the free cells, without a loop"
  phase = 0 -> free_list_matches();

invariant "each held cell is one writer's spare"
  phase = 0 ->
  (forall c : cell_t do
     owner[c] = HELD -> (!isundefined(w[held_by[c]].spare) & w[held_by[c]].spare = c)
   end &
   forall i : writer_t do
     !isundefined(w[i].spare) -> (owner[w[i].spare] = HELD & held_by[w[i].spare] = i)
   end);

invariant "each frame cell belongs to a live frame"
  phase = 0 ->
  forall c : cell_t do owner[c] = FRAME -> live_head(frame_of[c]) end;

invariant "no frame is left when traffic has stopped"
  (phase = 0 & quiescent()) -> frame_cells() = 0;
