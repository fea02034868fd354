const
  SLOTS: 2;
  LINES: 2;
  IDS: 2;
  ROWS: 3;
  DEPTH: 3;
  BEATS: 2;
  SEQS: 4;
  FAULTS: 1;

type
  slot_t: 0..SLOTS-1;
  line_t: 0..LINES-1;
  id_t: 0..IDS-1;
  row_t: 0..ROWS-1;
  pos_t: 0..DEPTH-1;
  count_t: 0..DEPTH;
  seq_t: 0..SEQS-1;
  beat_t: 0..BEATS;
  user_t: 0..SLOTS;
  half_t: 0..1;
  fault_t: 0..FAULTS;
  request_count_t: 0..LINES;

  mode_t: enum { RUN, DRAIN, HALT };
  resp_t: enum { OKAY, SLVERR };

  -- WAIT covers the request in the channel and the read on the bus
  line_state_t: enum { L_FREE, L_ALLOC, L_WAIT, L_HELD };

  line_entry_t: record
    state: line_state_t;
    row: row_t;
    users: user_t;
    beats: beat_t;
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

  request_t: record
    tag: line_t;
    row: row_t;
  end;

  read_t: record
    busy: boolean;
    tag: line_t;
    row: row_t;
    left: beat_t;
  end;

var
  mode: mode_t;
  faults_left: fault_t;

  -- gather
  lines: array[line_t] of line_entry_t;
  slots: array[slot_t] of slot_entry_t;
  queue: array[pos_t] of sample_t;
  queue_count: count_t;
  next_seq: seq_t;

  -- gather to dma request channel
  requests: array[line_t] of request_t;
  request_count: request_count_t;

  -- reads on the bus, one id each
  reads: array[id_t] of read_t;

  -- interpolator
  expect_seq: seq_t;

function find_line(r: row_t): 0..LINES;
begin
  for e: line_t do
    if lines[e].state != L_FREE & lines[e].row = r then
      return e;
    end;
  end;
  return LINES;
end;

function free_lines(): 0..LINES;
var n: 0..LINES;
begin
  n := 0;
  for e: line_t do
    if lines[e].state = L_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function first_free_line(): line_t;
begin
  for e: line_t do
    if lines[e].state = L_FREE then
      return e;
    end;
  end;
  error "no free line";
end;

function new_rows(y: row_t; count: half_t): 0..2;
var n: 0..2;
begin
  n := 0;
  for k: half_t do
    if k <= count & find_line(y + k) = LINES then
      n := n + 1;
    end;
  end;
  return n;
end;

function slot_ready(s: slot_t): boolean;
begin
  for k: half_t do
    if k < slots[s].count & lines[slots[s].line[k]].state != L_HELD then
      return false;
    end;
  end;
  return true;
end;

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

procedure clear_all();
begin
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
  next_seq := 0;
  expect_seq := 0;
  undefine requests;
  request_count := 0;
end;

-- reads on the bus belong to memory and outlive the clear
startstate "reset"
begin
  mode := RUN;
  faults_left := FAULTS;
  clear_all();
  undefine reads;
  for i: id_t do
    reads[i].busy := false;
  end;
end;

-- address generator

rule "hit sample"
  mode = RUN & queue_count < DEPTH
==>
begin
  queue[queue_count].hit := true;
  queue[queue_count].seq := next_seq;
  queue_count := queue_count + 1;
  next_seq := (next_seq + 1) % SEQS;
end;

-- a miss needs row y and, unless the other row is out of image, row y+1
ruleset s: slot_t; y: row_t; count: half_t do
  rule "miss sample"
    mode = RUN & queue_count < DEPTH & !slots[s].busy
    & y + count < ROWS
    & new_rows(y, count) <= free_lines()
    & forall t: slot_t do t < s -> slots[t].busy end
  ==>
  var e: 0..LINES;
  begin
    slots[s].busy := true;
    slots[s].count := count + 1;
    for k: half_t do
      if k <= count then
        e := find_line(y + k);
        if e != LINES then
          switch lines[e].state
            case L_ALLOC: cover "merge onto a line not yet requested" true;
            case L_WAIT: cover "merge onto an outstanding line" true;
            case L_HELD: cover "merge onto a held line" true;
          end;
        end;
        if e = LINES then
          e := first_free_line();
          lines[e].state := L_ALLOC;
          lines[e].row := y + k;
          lines[e].users := 0;
          lines[e].beats := 0;
        end;
        lines[e].users := lines[e].users + 1;
        slots[s].row[k] := y + k;
        slots[s].line[k] := e;
      end;
    end;

    queue[queue_count].hit := false;
    queue[queue_count].slot := s;
    queue[queue_count].seq := next_seq;
    queue_count := queue_count + 1;
    next_seq := (next_seq + 1) % SEQS;
  end;
end;

-- line request to the dma

ruleset e: line_t do
  rule "send line request"
    mode = RUN & lines[e].state = L_ALLOC
  ==>
  begin
    assert request_count < LINES "request channel overflow";
    requests[request_count].tag := e;
    requests[request_count].row := lines[e].row;
    request_count := request_count + 1;
    lines[e].state := L_WAIT;
  end;
end;

ruleset i: id_t do
  rule "dma issues read"
    mode = RUN & request_count > 0 & !reads[i].busy
  ==>
  begin
    reads[i].busy := true;
    reads[i].tag := requests[0].tag;
    reads[i].row := requests[0].row;
    reads[i].left := BEATS;
    for k: line_t do
      if k + 1 < request_count then
        requests[k] := requests[k + 1];
      end;
    end;
    request_count := request_count - 1;
    undefine requests[request_count];
  end;
end;

rule "dma drops queued requests"
  mode = DRAIN & request_count > 0
==>
begin
  undefine requests;
  request_count := 0;
end;

-- read data beats, any order between ids

ruleset i: id_t; r: resp_t do
  rule "read beat"
    reads[i].busy & (r = OKAY | (mode = RUN & faults_left > 0))
  ==>
  var tag: line_t;
      data: row_t;
      last: boolean;
  begin
    tag := reads[i].tag;
    data := reads[i].row;
    reads[i].left := reads[i].left - 1;
    last := reads[i].left = 0;
    if last then
      undefine reads[i];
      reads[i].busy := false;
    end;

    if r = SLVERR then
      mode := DRAIN;
      faults_left := faults_left - 1;
    end;

    -- beats are discarded while draining
    if mode != RUN then
      cover "beat discarded while draining" true;
    end;
    if mode = RUN then
      switch lines[tag].state
        case L_WAIT:
          assert lines[tag].row = data "beat carries another line's data";
          assert lines[tag].beats < BEATS "beat consumed twice";
          lines[tag].beats := lines[tag].beats + 1;
          if lines[tag].beats = BEATS then
            assert last "line complete before its last beat";
            if exists j: id_t do reads[j].busy end then
              cover "line completes while another read is outstanding" true;
            end;
            lines[tag].state := L_HELD;
          end;
        else
          error "beat for a line that is not outstanding";
      end;
    end;
  end;
end;

-- in-order release to the interpolator

rule "release sample"
  mode = RUN & queue_count > 0
  & (queue[0].hit | slot_ready(queue[0].slot))
==>
var s: slot_t;
    e: line_t;
begin
  assert queue[0].seq = expect_seq "sample released out of order";
  expect_seq := (expect_seq + 1) % SEQS;

  if !queue[0].hit then
    s := queue[0].slot;
    for k: half_t do
      if k < slots[s].count then
        e := slots[s].line[k];
        assert lines[e].state = L_HELD & lines[e].row = slots[s].row[k]
          "sample released with wrong line";
        assert lines[e].beats = BEATS "sample released before its data";
        lines[e].users := lines[e].users - 1;
        if lines[e].users = 0 then
          undefine lines[e];
          lines[e].state := L_FREE;
        end;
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

-- abort, drain and error clear

rule "abort"
  mode = RUN & faults_left > 0
==>
begin
  if exists i: id_t do reads[i].busy end then
    cover "abort with reads outstanding" true;
  end;
  mode := DRAIN;
  faults_left := faults_left - 1;
end;

rule "clear after drain"
  mode = DRAIN & request_count = 0
  & forall i: id_t do !reads[i].busy end
==>
begin
  clear_all();
  mode := HALT;
end;

rule "software clears error"
  mode = HALT
==>
begin
  mode := RUN;
end;

-- properties

invariant "line requested once while needed"
  forall e: line_t do forall f: line_t do
    (e != f & lines[e].state != L_FREE & lines[f].state != L_FREE)
      -> lines[e].row != lines[f].row
  end end;

invariant "one read per waiting line"
  mode = RUN ->
  forall e: line_t do
    (lines[e].state = L_WAIT) =
    (exists k: line_t do k < request_count & requests[k].tag = e end
     | exists i: id_t do reads[i].busy & reads[i].tag = e end)
  end;

invariant "no two reads for one line"
  mode = RUN ->
  forall i: id_t do forall j: id_t do
    (i != j & reads[i].busy & reads[j].busy) -> reads[i].tag != reads[j].tag
  end end;

invariant "line users match slots"
  forall e: line_t do
    lines[e].state != L_FREE -> lines[e].users = users_of(e)
  end;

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

liveness "samples drain"
  queue_count = 0 & mode = RUN;
