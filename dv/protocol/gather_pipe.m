const
  SLOTS: 2;
  LINES: 2;
  IDS: 2;
  ROWS: 3;
  DEPTH: 2;
  BEATS: 2;
  SEQS: 5;

type
  slot_t: 0..SLOTS-1;
  line_t: 0..LINES-1;
  match_t: 0..LINES;
  id_t: 0..IDS-1;
  beat_id_t: 0..IDS;
  row_t: 0..ROWS-1;
  pos_t: 0..DEPTH-1;
  count_t: 0..DEPTH;
  seq_t: 0..SEQS-1;
  beat_t: 0..BEATS;
  user_t: 0..SLOTS;
  half_t: 0..1;
  request_count_t: 0..LINES;

  input_t: enum { IN_NONE, IN_HIT, IN_MISS };
  line_state_t: enum { L_FREE, L_WAIT, L_HELD };

  line_entry_t: record
    state: line_state_t;
    row: row_t;
    users: user_t;
    beats: beat_t;
  end;

  -- stage 1 holds the sample, stage 2 also holds its registered lookup
  stage_t: record
    valid: boolean;
    hit: boolean;
    count: 1..2;
    row: array[half_t] of row_t;
    match: array[half_t] of match_t;
    seq: seq_t;
  end;

  slot_entry_t: record
    busy: boolean;
    count: 1..2;
    row: array[half_t] of row_t;
    line: array[half_t] of line_t;
  end;

  sample_t: record
    hit: boolean;
    slot: slot_t;
    seq: seq_t;
  end;

  read_t: record
    busy: boolean;
    tag: line_t;
    row: row_t;
    left: beat_t;
  end;

var
  stage1: stage_t;
  stage2: stage_t;
  lines: array[line_t] of line_entry_t;
  slots: array[slot_t] of slot_entry_t;
  queue: array[pos_t] of sample_t;
  queue_count: count_t;
  in_flight: seq_t;
  requests: array[line_t] of line_t;
  request_count: request_count_t;
  reads: array[id_t] of read_t;

function users_of(e: line_t): user_t;
var n: user_t;
begin
  n := 0;
  for s: slot_t do
    if slots[s].busy then
      for k: half_t do
        if k < slots[s].count & slots[s].line[k] = e then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function rows_in_flight(r: row_t): 0..LINES+IDS;
var n: 0..LINES+IDS;
begin
  n := 0;
  for k: line_t do
    if k < request_count & lines[requests[k]].row = r then
      n := n + 1;
    end;
  end;
  for i: id_t do
    if reads[i].busy & reads[i].row = r then
      n := n + 1;
    end;
  end;
  return n;
end;

function head_releasable(): boolean;
begin
  if queue_count = 0 then
    return false;
  end;
  if queue[0].hit then
    return true;
  end;
  for k: half_t do
    if k < slots[queue[0].slot].count
       & lines[slots[queue[0].slot].line[k]].state != L_HELD then
      return false;
    end;
  end;
  return true;
end;

startstate "reset"
begin
  undefine stage1;
  stage1.valid := false;
  undefine stage2;
  stage2.valid := false;
  undefine lines;
  for e: line_t do
    lines[e].state := L_FREE;
  end;
  undefine slots;
  for s: slot_t do
    slots[s].busy := false;
  end;
  undefine queue;
  queue_count := 0;
  in_flight := 0;
  undefine requests;
  request_count := 0;
  undefine reads;
  for i: id_t do
    reads[i].busy := false;
  end;
end;

-- one clock edge: every next value is computed from the current state

ruleset kind: input_t; y: row_t; c: half_t; beat: beat_id_t; ready: boolean do
  rule "cycle"
    (kind = IN_MISS | (y = 0 & c = 0))
    & (kind != IN_MISS | y + c < ROWS)
  ==>
  var
    dec: array[line_t] of user_t;
    inc: array[line_t] of user_t;
    free_now: array[line_t] of boolean;
    slot_free_now: array[slot_t] of boolean;
    held_next: array[line_t] of boolean;
    qc: count_t;
    release: boolean;
    advance2: boolean;
    advance1: boolean;
    need: 0..2;
    free_count: 0..LINES;
    slot: 0..SLOTS;
    m: match_t;
    e: line_t;
    s: slot_t;
    alloc_row: array[half_t] of row_t;
    alloc_line: array[half_t] of line_t;
    alloc_valid: array[half_t] of boolean;
    next1: stage_t;
    tag: line_t;
    issued: boolean;
    table: array[line_t] of line_entry_t;
  begin
    table := lines;
    for k: line_t do
      dec[k] := 0;
      inc[k] := 0;
      free_now[k] := lines[k].state = L_FREE;
      held_next[k] := false;
    end;
    for t: slot_t do
      slot_free_now[t] := !slots[t].busy;
    end;
    for k: half_t do
      alloc_valid[k] := false;
    end;
    undefine alloc_row;
    undefine alloc_line;

    -- release at the head of the sample queue
    release := false;
    if ready & queue_count > 0 then
      if queue[0].hit then
        release := true;
      else
        s := queue[0].slot;
        release := true;
        for k: half_t do
          if k < slots[s].count & lines[slots[s].line[k]].state != L_HELD then
            release := false;
          end;
        end;
      end;
    end;
    -- order tags count the samples ahead, so the released one must carry zero
    if release then
      assert queue[0].seq = 0 "sample released out of order";
      for k: pos_t do
        if k > 0 & k < queue_count then
          queue[k].seq := queue[k].seq - 1;
        end;
      end;
      if stage2.valid then
        stage2.seq := stage2.seq - 1;
      end;
      if stage1.valid then
        stage1.seq := stage1.seq - 1;
      end;
      in_flight := in_flight - 1;
      if !queue[0].hit then
        s := queue[0].slot;
        for k: half_t do
          if k < slots[s].count then
            e := slots[s].line[k];
            assert lines[e].row = slots[s].row[k] & lines[e].beats = BEATS
              "sample released with wrong or missing data";
            dec[e] := dec[e] + 1;
          end;
        end;
        undefine slots[s];
        slots[s].busy := false;
      end;
      for k: pos_t do
        if k + 1 < queue_count then
          queue[k] := queue[k + 1];
        end;
      end;
      queue_count := queue_count - 1;
      undefine queue[queue_count];
    end;

    -- one read beat returns
    if beat < IDS then
      if reads[beat].busy then
        tag := reads[beat].tag;
        assert lines[tag].state = L_WAIT "beat for a line that is not outstanding";
        assert lines[tag].row = reads[beat].row "beat carries another line's data";
        assert lines[tag].beats < BEATS "beat consumed twice";
        lines[tag].beats := lines[tag].beats + 1;
        held_next[tag] := lines[tag].beats = BEATS;
        reads[beat].left := reads[beat].left - 1;
        if reads[beat].left = 0 then
          undefine reads[beat];
          reads[beat].busy := false;
        end;
      end;
    end;

    -- dma takes one request a cycle on an id that was idle at the start of the cycle
    issued := false;
    for i: id_t do
      if !issued & request_count > 0 & !reads[i].busy & beat != i then
        issued := true;
        reads[i].busy := true;
        reads[i].tag := requests[0];
        reads[i].row := lines[requests[0]].row;
        reads[i].left := BEATS;
        if request_count > 1 then
          requests[0] := requests[1];
        end;
        request_count := request_count - 1;
        undefine requests[request_count];
      end;
    end;

    -- stage 2: a registered match on a line that has since been freed is dropped
    advance2 := false;
    if stage2.valid then
      if stage2.hit then
        advance2 := queue_count < DEPTH;
      else
        need := 0;
        for k: half_t do
          if k < stage2.count then
            m := stage2.match[k];
            if m != LINES then
              if free_now[m] then
                cover "registered match dropped after a free" true;
                stage2.match[k] := LINES;
              end;
            end;
            if stage2.match[k] = LINES then
              need := need + 1;
            end;
          end;
        end;
        free_count := 0;
        for k: line_t do
          if free_now[k] then
            free_count := free_count + 1;
          end;
        end;
        slot := SLOTS;
        for t: slot_t do
          if slot = SLOTS & slot_free_now[t] then
            slot := t;
          end;
        end;
        advance2 := queue_count < DEPTH & slot != SLOTS & need <= free_count;
        if slot != SLOTS & need > free_count then
          cover "stage 2 waits for a free line" true;
        end;
      end;
    end;

    qc := queue_count;
    if advance2 then
      if !stage2.hit then
        for k: half_t do
          if k < stage2.count then
            m := stage2.match[k];
            if m = LINES then
              for f: line_t do
                if m = LINES & free_now[f] then
                  m := f;
                  free_now[f] := false;
                end;
              end;
              assert m != LINES "no free line after the stall check";
              assert lines[m].state = L_FREE "allocated a line in use";
              lines[m].state := L_WAIT;
              lines[m].row := stage2.row[k];
              lines[m].users := 0;
              lines[m].beats := 0;
              assert request_count < LINES "request fifo overflow";
              requests[request_count] := m;
              request_count := request_count + 1;
              alloc_valid[k] := true;
              alloc_row[k] := stage2.row[k];
              alloc_line[k] := m;
            else
              assert lines[m].state != L_FREE & lines[m].row = stage2.row[k]
                "merged onto a line that holds another row";
            end;
            inc[m] := inc[m] + 1;
            slots[slot].line[k] := m;
            slots[slot].row[k] := stage2.row[k];
          end;
        end;
        slots[slot].busy := true;
        slots[slot].count := stage2.count;
        queue[queue_count].slot := slot;
      end;
      queue[queue_count].hit := stage2.hit;
      queue[queue_count].seq := stage2.seq;
      queue_count := queue_count + 1;
    end;

    -- stage 1: table lookup, with the bypass of the allocation made this cycle
    advance1 := stage1.valid & (advance2 | !stage2.valid);
    if advance1 then
      next1 := stage1;
      if !stage1.hit then
        for k: half_t do
          if k < stage1.count then
            next1.match[k] := LINES;
            for f: line_t do
              if table[f].state != L_FREE & table[f].row = stage1.row[k] then
                next1.match[k] := f;
              end;
            end;
            for j: half_t do
              if alloc_valid[j] then
                if alloc_row[j] = stage1.row[k] then
                  cover "bypass from the allocating sample" true;
                  next1.match[k] := alloc_line[j];
                end;
              end;
            end;
          end;
        end;
      end;
      stage2 := next1;
    elsif advance2 | !stage2.valid then
      undefine stage2;
      stage2.valid := false;
    end;

    -- line users: a merge and a release of one line in one cycle leave it allocated
    for k: line_t do
      if inc[k] > 0 & dec[k] > 0 then
        cover "merge and release of one line in one cycle" true;
      end;
      if inc[k] > 0 | dec[k] > 0 then
        lines[k].users := lines[k].users + inc[k] - dec[k];
        if lines[k].users = 0 then
          undefine lines[k];
          lines[k].state := L_FREE;
        end;
      end;
      if held_next[k] & lines[k].state = L_WAIT then
        lines[k].state := L_HELD;
      end;
    end;

    -- new sample from the address generator
    if advance1 | !stage1.valid then
      undefine stage1;
      stage1.valid := false;
      if kind != IN_NONE then
        stage1.valid := true;
        stage1.hit := kind = IN_HIT;
        stage1.seq := in_flight;
        in_flight := in_flight + 1;
        if kind = IN_MISS then
          stage1.count := c + 1;
          stage1.row[0] := y;
          if c = 1 then
            stage1.row[1] := y + 1;
          end;
        end;
      end;
    end;
  end;
end;

-- properties

invariant "line requested once while needed"
  forall e: line_t do forall f: line_t do
    (e != f & lines[e].state != L_FREE & lines[f].state != L_FREE)
      -> lines[e].row != lines[f].row
  end end;

invariant "no line requested twice"
  forall r: row_t do rows_in_flight(r) <= 1 end;

invariant "one read per waiting line"
  forall e: line_t do
    (lines[e].state = L_WAIT & lines[e].beats = 0) ->
    (exists k: line_t do k < request_count & requests[k] = e end
     | exists i: id_t do reads[i].busy & reads[i].tag = e end)
  end;

invariant "line users match slots"
  forall e: line_t do
    lines[e].state != L_FREE -> lines[e].users = users_of(e)
  end;

invariant "no line without users"
  forall e: line_t do lines[e].state != L_FREE -> lines[e].users > 0 end;

invariant "line freed only after its last user"
  forall s: slot_t do slots[s].busy ->
    forall k: half_t do k < slots[s].count ->
      (lines[slots[s].line[k]].state != L_FREE
       & lines[slots[s].line[k]].row = slots[s].row[k])
    end
  end;

invariant "every miss in the queue owns one slot"
  forall s: slot_t do
    slots[s].busy =
      exists k: pos_t do k < queue_count & !queue[k].hit & queue[k].slot = s end
  end;

-- an empty queue holds no slot or line, so stage 2 can always advance from it
liveness "queue head leaves"
  queue_count = 0 | head_releasable();
