const
  BUFFERS: 9;
  TILE: 15;
  PROGRAM: 30;
  QUEUE_DEPTH: 2;
  SERVICE_DEPTH: 2;
  MAX_READERS: 4;

  -- buffer numbers
  A0: 0;
  A1: 1;
  W0: 2;
  W1: 3;
  P0: 4;
  P1: 5;
  C0: 6;
  C1: 7;
  OB: 8;

type
  buffer_t: 0..BUFFERS-1;
  index_t: 0..PROGRAM-1;
  bit_t: 0..1;
  qpos_t: 0..QUEUE_DEPTH-1;
  qcount_t: 0..QUEUE_DEPTH;
  spos_t: 0..SERVICE_DEPTH-1;
  scount_t: 0..SERVICE_DEPTH;
  readers_t: 0..MAX_READERS;
  stream_t: 0..2;

  engine_t: enum { LOAD_ACT, LOAD_WGT, LOAD_PAR, COMPUTE, POST, STORE };
  kind_t: enum { K_A, K_W, K_P, K_C, K_O };
  role_t: enum { NONE, FIRST_WRITER, WRITER, LAST_WRITER, ONLY_WRITER, READER, LAST_READER };
  buffer_state_t: enum { FREE, FILLING, READY };

  instr_t: record
    index: index_t;
    lap: bit_t;
    seq: array[buffer_t] of bit_t;
  end;

  active_t: record
    instr: instr_t;
    pending: array[buffer_t] of boolean;
    stream: boolean;
  end;

  entry_t: record
    state: buffer_state_t;
    seq: bit_t;
  end;

  -- what the buffer holds: which first writer filled it and how many reads remain
  shadow_t: record
    source: index_t;
    lap: bit_t;
    full: boolean;
    readers: readers_t;
  end;

var
  -- layer walker
  running: boolean;
  position: index_t;
  lap: bit_t;
  toggle: array[buffer_t] of bit_t;

  -- command processor
  queue: array[engine_t] of array[qpos_t] of instr_t;
  queue_count: array[engine_t] of qcount_t;
  board: array[buffer_t] of entry_t;

  -- engines
  service: array[engine_t] of array[spos_t] of active_t;
  service_count: array[engine_t] of scount_t;
  stream_words: stream_t;

  shadow: array[buffer_t] of shadow_t;

-- program of two deformable tiles: offset convolution, then three weight
-- chunks of the paired deformable convolution into C0 and C1
function step_of(i: index_t): 0..TILE-1;
begin
  return i % TILE;
end;

function tile_of(i: index_t): bit_t;
begin
  return i / TILE;
end;

function engine_of(i: index_t): engine_t;
begin
  switch step_of(i)
    case 0: return LOAD_ACT;
    case 1, 5, 7, 9: return LOAD_WGT;
    case 4: return LOAD_PAR;
    case 2, 6, 8, 10: return COMPUTE;
    case 3, 11, 13: return POST;
    else return STORE;
  end;
end;

function kind_of(b: buffer_t): kind_t;
begin
  switch b
    case A0, A1: return K_A;
    case W0, W1: return K_W;
    case P0, P1: return K_P;
    case C0, C1: return K_C;
    else return K_O;
  end;
end;

function role_of(i: index_t; b: buffer_t): role_t;
var a: buffer_t;
    p: buffer_t;
begin
  a := A0 + tile_of(i);
  p := P0 + tile_of(i);
  switch step_of(i)
    case 0:
      if b = a then return ONLY_WRITER; end;
    case 1, 7:
      if b = W0 then return ONLY_WRITER; end;
    case 5, 9:
      if b = W1 then return ONLY_WRITER; end;
    case 4:
      if b = p then return ONLY_WRITER; end;
    case 2:
      if b = a then return READER; end;
      if b = W0 then return LAST_READER; end;
      if b = C0 then return ONLY_WRITER; end;
    case 3:
      if b = C0 then return LAST_READER; end;
      if b = OB then return ONLY_WRITER; end;
    case 6:
      if b = a | b = OB then return READER; end;
      if b = W1 then return LAST_READER; end;
      if b = C0 | b = C1 then return FIRST_WRITER; end;
    case 8:
      if b = a | b = OB then return READER; end;
      if b = W0 then return LAST_READER; end;
      if b = C0 | b = C1 then return WRITER; end;
    case 10:
      if b = a | b = OB | b = W1 then return LAST_READER; end;
      if b = C0 | b = C1 then return LAST_WRITER; end;
    case 11:
      if b = C0 then return LAST_READER; end;
      if b = p then return READER; end;
    case 13:
      if b = C1 | b = p then return LAST_READER; end;
  end;
  return NONE;
end;

function is_reader(r: role_t): boolean;
begin
  return r = READER | r = LAST_READER;
end;

function is_writer(r: role_t): boolean;
begin
  return r = FIRST_WRITER | r = WRITER | r = LAST_WRITER | r = ONLY_WRITER;
end;

function opens(r: role_t): boolean;
begin
  return r = FIRST_WRITER | r = ONLY_WRITER;
end;

function closes(r: role_t): boolean;
begin
  return r = LAST_WRITER | r = ONLY_WRITER;
end;

function streams(i: index_t): boolean;
begin
  return step_of(i) = 11 | step_of(i) = 13;
end;

-- the first writer of the data that instruction i reads or continues in b
function source_of(i: index_t; b: buffer_t): index_t;
var k: index_t;
begin
  k := i;
  while !opens(role_of(k, b)) do
    k := (k + PROGRAM - 1) % PROGRAM;
  end;
  return k;
end;

function source_lap(i: index_t; l: bit_t; b: buffer_t): bit_t;
begin
  if source_of(i, b) > i then
    return 1 - l;
  end;
  return l;
end;

function readers_of(source: index_t; b: buffer_t): readers_t;
var n: readers_t;
begin
  n := 0;
  for j: index_t do
    if is_reader(role_of(j, b)) & source_of(j, b) = source then
      n := n + 1;
    end;
  end;
  return n;
end;

function can_issue(x: instr_t): boolean;
var r: role_t;
begin
  for b: buffer_t do
    r := role_of(x.index, b);
    if opens(r) then
      if board[b].state != FREE then return false; end;
    elsif r != NONE then
      if is_writer(r) & board[b].state != FILLING then return false; end;
      if is_reader(r) & board[b].state != READY then return false; end;
      if board[b].seq != x.seq[b] then return false; end;
    end;
  end;
  return true;
end;

function all_idle(): boolean;
begin
  for e: engine_t do
    if queue_count[e] != 0 | service_count[e] != 0 then
      return false;
    end;
  end;
  return true;
end;

startstate "reset"
begin
  running := true;
  position := 0;
  lap := 0;
  for b: buffer_t do
    toggle[b] := 0;
    board[b].state := FREE;
    board[b].seq := 0;
  end;
  undefine queue;
  undefine service;
  for e: engine_t do
    queue_count[e] := 0;
    service_count[e] := 0;
  end;
  stream_words := 0;
  undefine shadow;
  for b: buffer_t do
    shadow[b].full := false;
    shadow[b].readers := 0;
  end;
end;

-- walker emits in program order and waits on a full queue

rule "walker emits"
  running & queue_count[engine_of(position)] < QUEUE_DEPTH
==>
var e: engine_t;
    x: instr_t;
    r: role_t;
begin
  e := engine_of(position);
  undefine x;
  x.index := position;
  x.lap := lap;
  for b: buffer_t do
    r := role_of(position, b);
    if opens(r) then
      toggle[b] := 1 - toggle[b];
    end;
    if r != NONE then
      x.seq[b] := toggle[b];
    end;
  end;
  queue[e][queue_count[e]] := x;
  queue_count[e] := queue_count[e] + 1;
  if position = PROGRAM - 1 then
    position := 0;
    lap := 1 - lap;
  else
    position := position + 1;
  end;
end;

rule "end of layer"
  running & position = 0
==>
begin
  running := false;
end;

rule "next layer"
  !running
==>
begin
  running := true;
end;

-- issue from the head of a queue once every named buffer allows it

ruleset e: engine_t do
  rule "issue"
    queue_count[e] > 0 & service_count[e] < SERVICE_DEPTH
    & (e = COMPUTE | e = POST | service_count[e] = 0)
    & can_issue(queue[e][0])
  ==>
  var x: instr_t;
      r: role_t;
  begin
    x := queue[e][0];
    if e = LOAD_ACT & board[A0 + 1 - tile_of(x.index)].state != FREE then
      cover "window load beside the other tile's window" true;
    end;
    if e = COMPUTE & service_count[e] > 0 then
      cover "compute issued behind a running compute" true;
    end;
    if e = POST & role_of(x.index, OB) = ONLY_WRITER & board[C1].state != FREE then
      cover "offset post while the pair's second buffer is in use" true;
    end;
    for k: qpos_t do
      if k + 1 < queue_count[e] then
        queue[e][k] := queue[e][k + 1];
      end;
    end;
    queue_count[e] := queue_count[e] - 1;
    undefine queue[e][queue_count[e]];

    for b: buffer_t do
      r := role_of(x.index, b);
      if opens(r) then
        assert shadow[b].readers = 0 "buffer overwritten before its last read";
        board[b].state := FILLING;
        board[b].seq := x.seq[b];
        shadow[b].source := x.index;
        shadow[b].lap := x.lap;
        shadow[b].full := false;
      elsif r != NONE then
        assert shadow[b].source = source_of(x.index, b)
               & shadow[b].lap = source_lap(x.index, x.lap, b)
          "instruction issued against another fill of its buffer";
        if is_reader(r) then
          assert shadow[b].full "buffer read before its fill completed";
        end;
      end;
    end;

    service[e][service_count[e]].instr := x;
    for b: buffer_t do
      service[e][service_count[e]].pending[b] := role_of(x.index, b) != NONE;
    end;
    service[e][service_count[e]].stream := streams(x.index) | e = STORE;
    service_count[e] := service_count[e] + 1;
  end;
end;

-- completion events, in order per kind within one engine

function event_allowed(e: engine_t; j: spos_t; b: buffer_t): boolean;
var x: instr_t;
    r: role_t;
    writes_left: 0..BUFFERS;
begin
  if j > 0 then
    for k: buffer_t do
      if service[e][0].pending[k] & kind_of(k) = kind_of(b) then
        return false;
      end;
    end;
  end;
  x := service[e][j].instr;
  r := role_of(x.index, b);
  -- the address generator reads offsets ahead of the scratchpad
  if kind_of(b) = K_A then
    for k: buffer_t do
      if service[e][j].pending[k] & kind_of(k) = K_O then return false; end;
    end;
  end;
  -- weights may still be read for the second group of a pair after the first
  -- group's last write, but every read ends before the final write
  if is_writer(r) then
    writes_left := 0;
    for k: buffer_t do
      if service[e][j].pending[k] then
        if is_writer(role_of(x.index, k)) then
          writes_left := writes_left + 1;
        elsif kind_of(k) != K_W then
          return false;
        end;
      end;
    end;
    if writes_left = 1 then
      for k: buffer_t do
        if service[e][j].pending[k] & is_reader(role_of(x.index, k)) then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

procedure retire_if_done(e: engine_t; j: spos_t);
begin
  if service[e][j].stream then return; end;
  for k: buffer_t do
    if service[e][j].pending[k] then return; end;
  end;
  for k: spos_t do
    if k >= j & k + 1 < service_count[e] then
      service[e][k] := service[e][k + 1];
    end;
  end;
  service_count[e] := service_count[e] - 1;
  undefine service[e][service_count[e]];
end;

ruleset e: engine_t; j: spos_t; b: buffer_t do
  rule "buffer event"
    j < service_count[e] & service[e][j].pending[b] & event_allowed(e, j, b)
  ==>
  var x: instr_t;
      r: role_t;
  begin
    x := service[e][j].instr;
    r := role_of(x.index, b);
    service[e][j].pending[b] := false;

    assert board[b].seq = x.seq[b] "event on another fill of its buffer";
    assert shadow[b].source = source_of(x.index, b)
           & shadow[b].lap = source_lap(x.index, x.lap, b)
      "event on data of another fill";

    if is_reader(r) then
      assert shadow[b].full & board[b].state = READY "read before the fill completed";
      if kind_of(b) = K_W
         & exists k: buffer_t do
             is_writer(role_of(x.index, k)) & !service[e][j].pending[k]
           end then
        cover "weight read after the first group's last write" true;
      end;
      shadow[b].readers := shadow[b].readers - 1;
      if r = LAST_READER then
        board[b].state := FREE;
      end;
    else
      assert board[b].state = FILLING "write into a buffer that is not filling";
      if closes(r) then
        board[b].state := READY;
        shadow[b].full := true;
        shadow[b].readers := readers_of(shadow[b].source, b);
      end;
    end;

    retire_if_done(e, j);
  end;
end;

-- the post-processor's word stream into the store engine

ruleset j: spos_t do
  rule "post stream drained"
    j < service_count[POST] & service[POST][j].stream
    & (j = 0 | !service[POST][0].stream)
    & service_count[STORE] > stream_words
    & forall k: buffer_t do !service[POST][j].pending[k] end
  ==>
  begin
    service[POST][j].stream := false;
    stream_words := stream_words + 1;
    retire_if_done(POST, j);
  end;
end;

rule "store write responses"
  service_count[STORE] > 0 & stream_words > 0
==>
begin
  stream_words := stream_words - 1;
  service[STORE][0].stream := false;
  retire_if_done(STORE, 0);
end;

-- properties

invariant "free buffer has no pending reads"
  forall b: buffer_t do board[b].state = FREE -> shadow[b].readers = 0 end;

invariant "ready buffer holds complete data"
  forall b: buffer_t do board[b].state = READY -> shadow[b].full end;

liveness "every instruction completes"
  !running & all_idle();
