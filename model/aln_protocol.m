-- Message protocol between tiles: request credits, admission, chunked grants, data, results

const
  TILES: 3;
  HOME: 2;          -- tile that holds the shared ring queue
  RETRIES: 1;       -- retries of a command after FULL, EMPTY or TIMEOUT
  CHUNKS: 2;        -- GRANT chunks per payload
  RECV_CHUNKS: 1;   -- chunk grants of a graph receive after its length notice
  LINKBUF: 1;       -- receive buffers per class at every tile
  CORE_ENTRIES: 2;  -- ordering table entries for core commands at the home
  COPY_ENTRIES: 1;  -- the same at tiles 0 and 1, all held by the running graph copy
  RING_SLOTS: 1;
  POOL_BUFFERS: 1;

type
  Tile: 0..TILES-1;
  SlotKind: enum {CORE_SLOT, ENGINE_SLOT};
  Op: enum {OP_ENQ, OP_DEQ, OP_RECV};
  MsgKind: enum {M_CMD, M_GRANT, M_RESULT, M_CREDIT, M_DATA};
  VClass: enum {VC_REQ, VC_RSP, VC_BULK};
  Status: enum {ST_OK, ST_EMPTY, ST_FULL, ST_TIMEOUT};
  Chunk: 0..CHUNKS;
  BufIndex: 0..LINKBUF-1;
  BufCount: 0..LINKBUF;
  EntryCount: 0..CORE_ENTRIES;

  -- op on CMD and DATA, last on GRANT and DATA, status on RESULT; the rest stays undefined.
  -- notice marks the buffer grant of a graph receive and the length notice that answers it.
  Msg: record
    kind: MsgKind;
    src: Tile;
    slot: SlotKind;
    op: Op;
    last: boolean;
    notice: boolean;
    status: Status;
  end;

  LinkBuf: record
    count: BufCount;
    q: array [BufIndex] of Msg;
  end;

  CoreState: enum {C_IDLE, C_SENT, C_DONE};
  Core: record
    state: CoreState;
    op: Op;
    retries_left: 0..RETRIES;
    got_result: boolean;
    got_data: boolean;
    status: Status;
    cq_full: boolean;
  end;

  -- E_BUFFER: a graph receive has its buffer and owes the buffer grant; E_NOTICE: it waits for
  -- the length notice before its chunks are granted
  EntryState: enum {E_FREE, E_ADMITTED, E_READY, E_BUFFER, E_NOTICE, E_XFER, E_PARKED, E_PUSH,
                    E_REPLY};
  Entry: record
    state: EntryState;
    op: Op;
    granted: Chunk;
    arrived: Chunk;
    status: Status;
  end;

  -- the graph copy holds a core entry on its own tile until its result; G_NOTICE: the buffer
  -- grant has come and the length notice is owed; G_STREAM: chunk grants are answered
  EngineState: enum {G_IDLE, G_WAIT_GRANT, G_NOTICE, G_STREAM, G_DONE};

var
  link: array [Tile] of array [VClass] of LinkBuf;
  core: array [Tile] of Core;
  credit: array [Tile] of array [Tile] of array [SlotKind] of boolean;
  entry: array [Tile] of array [Tile] of array [SlotKind] of Entry;
  core_entries: array [Tile] of EntryCount;
  engine_entry: array [Tile] of boolean;
  ring_count: 0..RING_SLOTS;
  ring_pending: 0..RING_SLOTS;
  pool: array [Tile] of 0..POOL_BUFFERS;
  dequeued: 0..POOL_BUFFERS;
  engine: array [Tile] of EngineState;

-- Fixed launch options: core 0 is sync, core 1 async, and both have a wait budget
function is_async(t: Tile): boolean;
begin
  return t = 1;
end;

function entry_limit(h: Tile): EntryCount;
begin
  return (h = HOME) ? CORE_ENTRIES : COPY_ENTRIES;
end;

function class_of(kind: MsgKind): VClass;
begin
  switch kind
    case M_CMD: return VC_REQ;
    case M_DATA: return VC_BULK;
    else return VC_RSP;
  endswitch;
end;

function chunks_of(o: Op): Chunk;
begin
  return (o = OP_RECV) ? RECV_CHUNKS : CHUNKS;
end;

function has_room(dst: Tile; kind: MsgKind): boolean;
begin
  return link[dst][class_of(kind)].count < LINKBUF;
end;

procedure send(dst: Tile; m: Msg);
var c: VClass;
begin
  c := class_of(m.kind);
  assert link[dst][c].count < LINKBUF "send without a link credit";
  link[dst][c].q[link[dst][c].count] := m;
  link[dst][c].count := link[dst][c].count + 1;
end;

procedure pop(dst: Tile; c: VClass);
begin
  for i: BufIndex do
    if i < link[dst][c].count - 1 then
      link[dst][c].q[i] := link[dst][c].q[i + 1];
    endif;
  endfor;
  link[dst][c].count := link[dst][c].count - 1;
  undefine link[dst][c].q[link[dst][c].count];
end;

function message(kind: MsgKind; src: Tile; slot: SlotKind): Msg;
var m: Msg;
begin
  undefine m;
  m.kind := kind;
  m.src := src;
  m.slot := slot;
  m.notice := false;
  return m;
end;

function command(src: Tile; slot: SlotKind; op: Op): Msg;
var m: Msg;
begin
  m := message(M_CMD, src, slot);
  m.op := op;
  return m;
end;

function grant(src: Tile; slot: SlotKind; last: boolean; notice: boolean): Msg;
var m: Msg;
begin
  m := message(M_GRANT, src, slot);
  m.last := last;
  m.notice := notice;
  return m;
end;

function data(src: Tile; slot: SlotKind; op: Op; last: boolean; notice: boolean): Msg;
var m: Msg;
begin
  m := message(M_DATA, src, slot);
  m.op := op;
  m.last := last;
  m.notice := notice;
  return m;
end;

function result(src: Tile; slot: SlotKind; st: Status): Msg;
var m: Msg;
begin
  m := message(M_RESULT, src, slot);
  m.status := st;
  return m;
end;

procedure free_entry(h: Tile; src: Tile; s: SlotKind);
begin
  undefine entry[h][src][s];
  entry[h][src][s].state := E_FREE;
end;

-- Home side: an entry finishes and answers its initiator
procedure reply(h: Tile; src: Tile; s: SlotKind; st: Status);
begin
  entry[h][src][s].status := st;
  entry[h][src][s].state := E_REPLY;
  undefine entry[h][src][s].granted;
  undefine entry[h][src][s].arrived;
end;

-- Retry the heads of the wait lists after the ring changed
procedure wake(h: Tile);
begin
  for src: Tile do
    if entry[h][src][CORE_SLOT].state = E_PARKED then
      entry[h][src][CORE_SLOT].state := E_READY;
    endif;
  endfor;
end;

function parked_at(h: Tile): EntryCount;
var n: EntryCount;
begin
  n := 0;
  for src: Tile do
    if entry[h][src][CORE_SLOT].state = E_PARKED then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Parking keeps one core entry unparked, so a producer can always get in
function may_park(h: Tile): boolean;
begin
  return parked_at(h) < CORE_ENTRIES - 1;
end;

function running_core_entries(h: Tile): EntryCount;
var n: EntryCount;
begin
  n := 0;
  for src: Tile do
    if entry[h][src][CORE_SLOT].state != E_FREE & entry[h][src][CORE_SLOT].state != E_ADMITTED then
      n := n + 1;
    endif;
  endfor;
  if h != HOME & engine[h] != G_DONE then
    n := n + 1;
  endif;
  return n;
end;

procedure reset_all();
begin
  for t: Tile do
    for c: VClass do
      link[t][c].count := 0;
      undefine link[t][c].q;
    endfor;
    undefine core[t];
    core[t].state := (t = HOME) ? C_DONE : C_IDLE;
    core[t].retries_left := 0;
    core[t].got_result := false;
    core[t].got_data := false;
    core[t].cq_full := false;
    for h: Tile do
      for s: SlotKind do
        credit[t][h][s] := true;
        free_entry(t, h, s);
      endfor;
    endfor;
    core_entries[t] := (t = HOME) ? 0 : 1;
    engine_entry[t] := false;
    pool[t] := POOL_BUFFERS;
    engine[t] := (t = HOME) ? G_DONE : G_IDLE;
  endfor;
  ring_count := 0;
  ring_pending := 0;
  dequeued := 0;
end;

---------------------------------------------------------------------------------------------
-- Cores on tiles 0 and 1 launch one command each on the shared queue
ruleset t: Tile; o: Op do
  rule "core launches"
    t != HOME & core[t].state = C_IDLE & isundefined(core[t].op) & o != OP_RECV
    & credit[t][HOME][CORE_SLOT] & has_room(HOME, M_CMD)
  ==>
  begin
    credit[t][HOME][CORE_SLOT] := false;
    core[t].state := C_SENT;
    core[t].op := o;
    core[t].retries_left := RETRIES;
    send(HOME, command(t, CORE_SLOT, o));
  end;
end;

ruleset t: Tile do
  rule "core retries"
    core[t].state = C_IDLE & !isundefined(core[t].op) & core[t].retries_left > 0
    & core[t].status != ST_OK & credit[t][HOME][CORE_SLOT] & has_room(HOME, M_CMD)
  ==>
  begin
    credit[t][HOME][CORE_SLOT] := false;
    core[t].state := C_SENT;
    core[t].retries_left := core[t].retries_left - 1;
    core[t].got_result := false;
    core[t].got_data := false;
    undefine core[t].status;
    send(HOME, command(t, CORE_SLOT, core[t].op));
  end;

  rule "core drains its completion queue"
    core[t].cq_full
  ==>
  begin
    core[t].cq_full := false;
  end;

  rule "core finishes"
    core[t].state = C_IDLE & !isundefined(core[t].op) & !core[t].cq_full
  ==>
  begin
    undefine core[t];
    core[t].state := C_DONE;
    core[t].retries_left := 0;
    core[t].got_result := false;
    core[t].got_data := false;
    core[t].cq_full := false;
  end;
end;

-- Graph copies on tiles 0 and 1 send each other their output
ruleset t: Tile do
  rule "engine requests a receive buffer"
    t != HOME & engine[t] = G_IDLE & credit[t][1 - t][ENGINE_SLOT] & has_room(1 - t, M_CMD)
  ==>
  begin
    credit[t][1 - t][ENGINE_SLOT] := false;
    engine[t] := G_WAIT_GRANT;
    send(1 - t, command(t, ENGINE_SLOT, OP_RECV));
  end;

  rule "engine sends its length notice"
    engine[t] = G_NOTICE & has_room(1 - t, M_DATA)
  ==>
  begin
    engine[t] := G_STREAM;
    send(1 - t, data(t, ENGINE_SLOT, OP_RECV, false, true));
  end;
end;

---------------------------------------------------------------------------------------------
-- Receive side of every tile
ruleset d: Tile do
  rule "command lands in its admission entry"
    link[d][VC_REQ].count > 0
  ==>
  var m: Msg;
  begin
    m := link[d][VC_REQ].q[0];
    if m.kind != M_CMD then
      error "unexpected message in the request class";
    endif;
    assert entry[d][m.src][m.slot].state = E_FREE "admission entry busy: credit broken";
    entry[d][m.src][m.slot].state := E_ADMITTED;
    entry[d][m.src][m.slot].op := m.op;
    pop(d, VC_REQ);
  end;

  rule "response sinks"
    link[d][VC_RSP].count > 0
  ==>
  var m: Msg;
  begin
    m := link[d][VC_RSP].q[0];
    switch m.kind
      case M_CREDIT:
        assert !credit[d][m.src][m.slot] "credit returned twice";
        credit[d][m.src][m.slot] := true;
      case M_GRANT:
        if m.slot = ENGINE_SLOT & m.notice then
          if engine[d] != G_WAIT_GRANT then
            error "buffer grant for an engine that expects none";
          endif;
          engine[d] := G_NOTICE;
        elsif m.slot = ENGINE_SLOT then
          -- the copy streams each chunk as its grant comes, like a core's payload mover
          if engine[d] != G_STREAM then
            error "chunk grant for an engine that has sent no notice";
          endif;
          if !has_room(m.src, M_DATA) then
            return;
          endif;
          send(m.src, data(d, ENGINE_SLOT, OP_RECV, m.last, false));
        else
          -- the core's payload mover reads the chunk and streams it; it holds nothing else
          if core[d].state != C_SENT | core[d].op != OP_ENQ then
            error "grant for a core that expects none";
          endif;
          if !has_room(m.src, M_DATA) then
            return;
          endif;
          send(m.src, data(d, CORE_SLOT, OP_ENQ, m.last, false));
        endif;
      case M_RESULT:
        if m.slot = ENGINE_SLOT then
          if engine[d] != G_STREAM & !(engine[d] = G_WAIT_GRANT & m.status = ST_EMPTY) then
            error "result for an engine that expects none";
          endif;
          engine[d] := G_DONE;
          core_entries[d] := core_entries[d] - 1;
        else
          if core[d].state != C_SENT | core[d].got_result then
            error "result for a core that expects none";
          endif;
          core[d].got_result := true;
          core[d].status := m.status;
        endif;
      else
        error "unexpected message in the response class";
    endswitch;
    pop(d, VC_RSP);
  end;

  rule "bulk data sinks into memory"
    link[d][VC_BULK].count > 0
  ==>
  var m: Msg;
  begin
    m := link[d][VC_BULK].q[0];
    if m.kind != M_DATA then
      error "unexpected message in the bulk class";
    endif;
    if m.op = OP_DEQ then
      if core[d].state != C_SENT | core[d].op != OP_DEQ | core[d].got_data then
        error "dequeue data that nobody asked for";
      endif;
      core[d].got_data := true;
    elsif m.notice then
      if entry[d][m.src][m.slot].state != E_NOTICE then
        error "length notice for a receive that expects none";
      endif;
      entry[d][m.src][m.slot].state := E_XFER;
      entry[d][m.src][m.slot].granted := 0;
      entry[d][m.src][m.slot].arrived := 0;
    else
      if entry[d][m.src][m.slot].state != E_XFER
         | entry[d][m.src][m.slot].arrived >= entry[d][m.src][m.slot].granted then
        error "payload data for an entry that asked for none";
      endif;
      entry[d][m.src][m.slot].arrived := entry[d][m.src][m.slot].arrived + 1;
    endif;
    pop(d, VC_BULK);
  end;

  -- A sync command completes on its result (and its data, for a dequeue); an async one
  -- completes into the completion queue, which holds one entry
  rule "core completes"
    core[d].state = C_SENT & core[d].got_result
    & (core[d].op != OP_DEQ | core[d].status != ST_OK | core[d].got_data)
    & (!is_async(d) | !core[d].cq_full)
  ==>
  begin
    if is_async(d) then
      core[d].cq_full := true;
    endif;
    core[d].state := C_IDLE;
  end;
end;

---------------------------------------------------------------------------------------------
-- Home: admission, ordering table and execution
ruleset h: Tile; src: Tile; s: SlotKind do
  rule "admission grants an entry"
    entry[h][src][s].state = E_ADMITTED & has_room(src, M_CREDIT)
    & (s = CORE_SLOT -> core_entries[h] < entry_limit(h))
    & (s = ENGINE_SLOT -> !engine_entry[h])
  ==>
  begin
    if s = CORE_SLOT then
      core_entries[h] := core_entries[h] + 1;
    else
      engine_entry[h] := true;
    endif;
    entry[h][src][s].state := E_READY;
    send(src, message(M_CREDIT, h, s));
  end;

  rule "operation executes"
    entry[h][src][s].state = E_READY
  ==>
  var e: Entry;
  begin
    e := entry[h][src][s];
    switch e.op
      case OP_ENQ:
        if ring_count + ring_pending >= RING_SLOTS | pool[h] = 0 then
          if may_park(h) then
            entry[h][src][s].state := E_PARKED;
          else
            reply(h, src, s, (pool[h] = 0) ? ST_EMPTY : ST_FULL);
          endif;
        else
          pool[h] := pool[h] - 1;
          ring_pending := ring_pending + 1;
          entry[h][src][s].state := E_XFER;
          entry[h][src][s].granted := 0;
          entry[h][src][s].arrived := 0;
        endif;
      case OP_DEQ:
        if ring_count = 0 then
          if may_park(h) then
            entry[h][src][s].state := E_PARKED;
          else
            reply(h, src, s, ST_EMPTY);
          endif;
        else
          ring_count := ring_count - 1;
          dequeued := dequeued + 1;
          entry[h][src][s].state := E_PUSH;
          wake(h);
        endif;
      case OP_RECV:
        -- engine commands never wait
        if pool[h] = 0 then
          reply(h, src, s, ST_EMPTY);
        else
          pool[h] := pool[h] - 1;
          entry[h][src][s].state := E_BUFFER;
        endif;
    endswitch;
  end;

  rule "home grants the buffer of a graph receive"
    entry[h][src][s].state = E_BUFFER & has_room(src, M_GRANT)
  ==>
  begin
    entry[h][src][s].state := E_NOTICE;
    send(src, grant(h, s, false, true));
  end;

  rule "home grants a chunk"
    entry[h][src][s].state = E_XFER & entry[h][src][s].granted < chunks_of(entry[h][src][s].op)
    & entry[h][src][s].granted = entry[h][src][s].arrived & has_room(src, M_GRANT)
  ==>
  begin
    entry[h][src][s].granted := entry[h][src][s].granted + 1;
    send(src, grant(h, s, entry[h][src][s].granted = chunks_of(entry[h][src][s].op), false));
  end;

  rule "second phase publishes"
    entry[h][src][s].state = E_XFER & entry[h][src][s].arrived = chunks_of(entry[h][src][s].op)
  ==>
  begin
    if entry[h][src][s].op = OP_ENQ then
      ring_pending := ring_pending - 1;
      ring_count := ring_count + 1;
      wake(h);
    endif;
    reply(h, src, s, ST_OK);
  end;

  rule "home pushes dequeued data"
    entry[h][src][s].state = E_PUSH & has_room(src, M_DATA)
  ==>
  begin
    send(src, data(h, s, OP_DEQ, true, false));
    dequeued := dequeued - 1;
    pool[h] := pool[h] + 1;
    wake(h);
    reply(h, src, s, ST_OK);
  end;

  rule "parked operation times out"
    entry[h][src][s].state = E_PARKED
  ==>
  begin
    reply(h, src, s, ST_TIMEOUT);
  end;

  rule "result leaves and the entry frees"
    entry[h][src][s].state = E_REPLY & has_room(src, M_RESULT)
  ==>
  begin
    send(src, result(h, s, entry[h][src][s].status));
    if s = CORE_SLOT then
      core_entries[h] := core_entries[h] - 1;
    else
      engine_entry[h] := false;
    endif;
    free_entry(h, src, s);
  end;
end;

-- Everything has completed, so the tiles start over. This keeps the final state from
-- reading as a deadlock.
rule "traffic starts over"
  forall t: Tile do core[t].state = C_DONE & engine[t] = G_DONE endforall
==>
begin
  reset_all();
end;

---------------------------------------------------------------------------------------------
startstate
begin
  reset_all();
end;

---------------------------------------------------------------------------------------------
invariant "request credit conserved"
  forall t: Tile do forall h: Tile do forall s: SlotKind do
    (credit[t][h][s] ? 1 : 0)
    + ((exists i: BufIndex do i < link[h][VC_REQ].count & link[h][VC_REQ].q[i].src = t
          & link[h][VC_REQ].q[i].slot = s endexists) ? 1 : 0)
    + ((entry[h][t][s].state = E_ADMITTED) ? 1 : 0)
    + ((exists i: BufIndex do i < link[t][VC_RSP].count & link[t][VC_RSP].q[i].kind = M_CREDIT
          & link[t][VC_RSP].q[i].src = h & link[t][VC_RSP].q[i].slot = s endexists) ? 1 : 0)
    = 1
  endforall endforall endforall;

invariant "home buffers conserved"
  pool[HOME] + ring_pending + ring_count + dequeued = POOL_BUFFERS;

invariant "core entries counted"
  forall h: Tile do
    core_entries[h] = running_core_entries(h) & core_entries[h] <= entry_limit(h)
  endforall;

liveness "every command completes"
  forall t: Tile do core[t].state = C_DONE & engine[t] = G_DONE endforall;
