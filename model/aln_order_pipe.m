-- Ordering table and descriptor cache of one home, cycle by cycle

const
  ENTRIES: 3;
  HANDLES: 2;
  EXEC_CYCLES: 2;   -- execute phase, dispatch to line write and token release
  NONE: ENTRIES;    -- empty link

type
  EntryId: 0..ENTRIES-1;
  Link: 0..ENTRIES;
  Handle: 0..HANDLES-1;
  Kind: enum {K_PAYLOAD, K_PTR, K_INVAL};   -- ENQ, ENQ_PTR, DESC_INVALIDATE
  Phase: enum {S_FREE, S_ALLOC, S_WAIT, S_EXEC, S_PEND, S_READY2, S_EXEC2};

  -- S_ALLOC: in the match pipe; S_WAIT, S_EXEC: in the handle chain; S_PEND: first phase done,
  -- awaiting data; S_READY2: second phase (or a queued ENQ_PTR publish) awaiting the token
  Entry: record
    phase: Phase;
    kind: Kind;
    handle: Handle;
    head: boolean;
    next: Link;
    timer: 0..EXEC_CYCLES-1;
  end;

  -- Every copy of a line records whether it holds the newest version of its handle
  Line: record
    valid: boolean;
    handle: Handle;
    fresh: boolean;
    dirty: boolean;
  end;

var
  ent: array [EntryId] of Entry;
  older: array [EntryId] of array [EntryId] of boolean;
  cmp_valid: boolean;
  cmp_entry: EntryId;
  enc_valid: boolean;
  enc_entry: EntryId;
  enc_tail: Link;
  way: Line;                      -- one set of one way
  way_write: boolean;             -- line write waiting for the bank
  way_read: boolean;              -- bank read this cycle, always false between cycles
  forward: Line;                  -- one forwarding entry
  mem_fresh: array [Handle] of boolean;
  dropped: array [Handle] of boolean;
  miss_valid: boolean;
  miss_handle: Handle;
  overtakes: 0..ENTRIES;          -- ops appended on the pinned handle while a miss waits

function in_chain(e: EntryId): boolean;
begin
  return ent[e].phase = S_WAIT | ent[e].phase = S_EXEC;
end;

function busy_on(h: Handle): boolean;
begin
  return exists e: EntryId do (ent[e].phase = S_EXEC | ent[e].phase = S_EXEC2)
    & ent[e].handle = h endexists;
end;

function second_pending(e: EntryId): boolean;
begin
  return ent[e].phase = S_PEND | ent[e].phase = S_READY2;
end;

function seconds_on(h: Handle): boolean;
begin
  return exists e: EntryId do ent[e].phase != S_FREE & ent[e].handle = h & second_pending(e)
  endexists;
end;

-- A line stays pinned while its handle has a chain or a pending second phase
function pinned(): boolean;
begin
  return way.valid & exists e: EntryId do
    ent[e].phase != S_FREE & ent[e].phase != S_ALLOC & ent[e].handle = way.handle endexists;
end;

function resident(h: Handle): boolean;
begin
  return way.valid & way.handle = h;
end;

-- Oldest pending second phase of a handle
function oldest_second(h: Handle): Link;
begin
  for e: EntryId do
    if ent[e].phase != S_FREE & ent[e].handle = h & second_pending(e)
       & !(exists f: EntryId do f != e & ent[f].phase != S_FREE & ent[f].handle = h
             & second_pending(f) & older[f][e] endexists) then
      return e;
    endif;
  endfor;
  return NONE;
end;

function chain_head(h: Handle): Link;
begin
  for e: EntryId do
    if ent[e].phase = S_WAIT & ent[e].handle = h & ent[e].head then
      return e;
    endif;
  endfor;
  return NONE;
end;

function yet_to_publish(e: EntryId): boolean;
begin
  switch ent[e].kind
    case K_PAYLOAD:
      return ent[e].phase != S_FREE & ent[e].phase != S_EXEC2;
    case K_PTR:
      return ent[e].phase = S_ALLOC | ent[e].phase = S_WAIT | ent[e].phase = S_READY2;
    else
      return false;
  endswitch;
end;

---------------------------------------------------------------------------------------------
-- Order checks, made when an effect takes place
procedure check_first(e: EntryId);
begin
  for f: EntryId do
    if f != e & (ent[f].phase = S_ALLOC | ent[f].phase = S_WAIT)
       & ent[f].handle = ent[e].handle & older[f][e] then
      error "first phases out of arrival order";
    endif;
  endfor;
end;

procedure check_publish(e: EntryId);
begin
  for f: EntryId do
    if f != e & ent[f].phase != S_FREE & ent[f].handle = ent[e].handle & older[f][e]
       & yet_to_publish(f) then
      error "publish out of arrival order";
    endif;
  endfor;
end;

procedure check_invalidate(e: EntryId);
begin
  for f: EntryId do
    if f != e & ent[f].phase != S_FREE & ent[f].handle = ent[e].handle & older[f][e] then
      error "invalidate ahead of an older operation";
    endif;
  endfor;
end;

procedure check_line(h: Handle);
begin
  if forward.valid & forward.handle = h then
    if !forward.fresh then
      error "stale line from the forwarding entry";
    endif;
  else
    assert resident(h) "dispatch without the line";
    way_read := true;
    if !way.fresh | way_write then
      error "stale line from the cache";
    endif;
  endif;
end;

---------------------------------------------------------------------------------------------
procedure free_entry(e: EntryId);
begin
  undefine ent[e];
  ent[e].phase := S_FREE;
  for f: EntryId do
    older[e][f] := false;
    older[f][e] := false;
  endfor;
end;

procedure leave_chain(e: EntryId);
begin
  if ent[e].next != NONE then
    ent[ent[e].next].head := true;
  endif;
  ent[e].next := NONE;
  ent[e].head := false;
end;

procedure drain_write();
begin
  if way_write then
    way.fresh := true;
    way_write := false;
  endif;
end;

procedure write_line(h: Handle);
begin
  assert resident(h) "line write without the line";
  way_write := true;
  way.dirty := true;
  mem_fresh[h] := false;
  forward.valid := true;
  forward.handle := h;
  forward.fresh := true;
  undefine forward.dirty;
end;

-- DESC_INVALIDATE writes back and drops the line, and clears the forwarding entry too, because
-- software may rewrite the descriptor once the invalidate has completed
procedure invalidate(h: Handle);
begin
  if resident(h) then
    drain_write();
    if way.dirty then
      mem_fresh[h] := way.fresh;
    endif;
    undefine way;
    way.valid := false;
  endif;
  if forward.valid & forward.handle = h then
    undefine forward;
    forward.valid := false;
  endif;
  dropped[h] := true;
end;

procedure finish(e: EntryId);
var h: Handle;
begin
  h := ent[e].handle;
  if ent[e].phase = S_EXEC2 then
    write_line(h);
    free_entry(e);
  else
    leave_chain(e);
    switch ent[e].kind
      case K_PAYLOAD:
        write_line(h);
        ent[e].phase := S_PEND;
        undefine ent[e].timer;
      case K_PTR:
        write_line(h);
        free_entry(e);
      case K_INVAL:
        invalidate(h);
        free_entry(e);
    endswitch;
  endif;
end;

procedure start_exec(e: EntryId; p: Phase);
begin
  ent[e].phase := p;
  ent[e].timer := EXEC_CYCLES - 1;
end;

-- Try to dispatch the next operation of handle h; returns whether the slot was used
function dispatch(h: Handle): boolean;
var s: Link;
var f: Link;
begin
  if busy_on(h) | (miss_valid & miss_handle = h) then
    return false;
  endif;

  -- second phases first, in arrival order
  s := oldest_second(h);
  if s != NONE & ent[s].phase = S_READY2 then
    check_publish(s);
    check_line(h);
    start_exec(s, S_EXEC2);
    return true;
  endif;

  f := chain_head(h);
  if f = NONE then
    return false;
  endif;
  if ent[f].kind = K_INVAL then
    if seconds_on(h) then
      return false;
    endif;
    check_first(f);
    check_invalidate(f);
    start_exec(f, S_EXEC);
    return true;
  endif;
  if ent[f].kind = K_PTR & seconds_on(h) then
    -- queue the publish behind the pending second phases
    check_first(f);
    leave_chain(f);
    ent[f].phase := S_READY2;
    return true;
  endif;

  if !resident(h) then
    if miss_valid then
      return false;
    endif;
    miss_valid := true;
    miss_handle := h;
    overtakes := 0;
    return true;
  endif;

  check_first(f);
  if ent[f].kind = K_PTR then
    check_publish(f);
  endif;
  check_line(h);
  start_exec(f, S_EXEC);
  return true;
end;

---------------------------------------------------------------------------------------------
-- One clock cycle. Inputs: a new operation (kind, handle), the last DATA of one pending
-- transfer, and which handle the dispatcher looks at first.
ruleset arrive: boolean; kind: Kind; handle: Handle; data_for: Link; first: Handle do
  rule "cycle"
    (arrive | (kind = K_PAYLOAD & handle = 0))
    & (data_for = NONE | ent[data_for].phase = S_PEND)
  ==>
  var hold: boolean;
  var tail: Link;
  var released: array [Handle] of boolean;
  var used: boolean;
  var h: Handle;
  var e: EntryId;
  var t: Link;
  var free_slot: Link;
  var bank_write: boolean;
  begin
    bank_write := way_write;

    -- registered state seen by the compare stage and the hold
    hold := miss_valid & pinned();
    tail := NONE;
    if cmp_valid then
      h := ent[cmp_entry].handle;
      for f: EntryId do
        if tail = NONE & in_chain(f) & ent[f].handle = h & ent[f].next = NONE then
          tail := f;
        endif;
      endfor;
      -- the entry in the encode stage is not yet in the chain the compare saw
      if enc_valid & ent[enc_entry].handle = h then
        tail := enc_entry;
      endif;
    endif;

    -- execute phases end: line write and token release
    for h2: Handle do
      released[h2] := false;
    endfor;
    for f: EntryId do
      if ent[f].phase = S_EXEC | ent[f].phase = S_EXEC2 then
        if ent[f].timer > 0 then
          ent[f].timer := ent[f].timer - 1;
        else
          released[ent[f].handle] := true;
          finish(f);
        endif;
      endif;
    endfor;

    -- miss fill once the way unpins; the memory port orders the fill behind the writeback
    if miss_valid & !pinned() then
      drain_write();
      if way.valid & way.dirty then
        mem_fresh[way.handle] := way.fresh;
      endif;
      way.valid := true;
      way.handle := miss_handle;
      way.fresh := mem_fresh[miss_handle];
      way.dirty := false;
      dropped[miss_handle] := false;
      miss_valid := false;
      undefine miss_handle;
      overtakes := 0;
    endif;

    -- dispatch, one operation per cycle
    used := false;
    if !released[first] then
      used := dispatch(first);
    endif;
    if !used & !released[1 - first] then
      used := dispatch(1 - first);
    endif;

    -- encode stage appends behind the tail, unless the tail left the chain meanwhile
    if enc_valid then
      e := enc_entry;
      t := enc_tail;
      h := ent[e].handle;
      ent[e].phase := S_WAIT;
      ent[e].next := NONE;
      if t != NONE & in_chain(t) & ent[t].handle = h & ent[t].next = NONE then
        ent[t].next := e;
        ent[e].head := false;
      else
        ent[e].head := true;
      endif;
      if miss_valid & resident(h) & ent[e].kind != K_INVAL & overtakes < ENTRIES then
        overtakes := overtakes + 1;
      endif;
      enc_valid := false;
      undefine enc_entry;
      undefine enc_tail;
    endif;

    -- compare stage moves on, unless held behind a miss on its set
    if cmp_valid & !(hold & ent[cmp_entry].kind != K_INVAL) then
      enc_valid := true;
      enc_entry := cmp_entry;
      enc_tail := tail;
      cmp_valid := false;
      undefine cmp_entry;
    endif;

    -- admission hands over a new operation when an entry is free
    if arrive & !cmp_valid then
      free_slot := NONE;
      for f: EntryId do
        if free_slot = NONE & ent[f].phase = S_FREE then
          free_slot := f;
        endif;
      endfor;
      if free_slot != NONE then
        e := free_slot;
        ent[e].phase := S_ALLOC;
        ent[e].kind := kind;
        ent[e].handle := handle;
        ent[e].head := false;
        ent[e].next := NONE;
        for f: EntryId do
          older[f][e] := f != e & ent[f].phase != S_FREE;
          older[e][f] := false;
        endfor;
        cmp_valid := true;
        cmp_entry := e;
      endif;
    endif;

    -- the bank takes a line write one cycle later, and a dispatch read of the way
    -- pushes it back another cycle
    if bank_write & !way_read then
      drain_write();
    endif;
    way_read := false;

    -- the last DATA of a transfer arrives
    if data_for != NONE then
      ent[data_for].phase := S_READY2;
    endif;
  end;
end;

-- Software rewrites a descriptor after its invalidate, while no operation uses the handle
ruleset h: Handle do
  rule "software rewrites an invalidated descriptor"
    dropped[h] & !resident(h)
    & !(exists e: EntryId do ent[e].phase != S_FREE & ent[e].handle = h endexists)
  ==>
  begin
    mem_fresh[h] := true;
    if forward.valid & forward.handle = h then
      forward.fresh := false;
    endif;
    dropped[h] := false;
  end;
end;

---------------------------------------------------------------------------------------------
startstate
begin
  for e: EntryId do
    free_entry(e);
  endfor;
  cmp_valid := false;
  undefine cmp_entry;
  enc_valid := false;
  undefine enc_entry;
  undefine enc_tail;
  undefine way;
  way.valid := false;
  way_write := false;
  way_read := false;
  undefine forward;
  forward.valid := false;
  for h: Handle do
    mem_fresh[h] := true;
    dropped[h] := false;
  endfor;
  miss_valid := false;
  undefine miss_handle;
  overtakes := 0;
end;

---------------------------------------------------------------------------------------------
invariant "one execute phase per handle"
  forall h: Handle do
    forall e: EntryId do forall f: EntryId do
      (e != f & ent[e].phase != S_FREE & ent[f].phase != S_FREE
       & ent[e].handle = h & ent[f].handle = h)
      -> !((ent[e].phase = S_EXEC | ent[e].phase = S_EXEC2)
           & (ent[f].phase = S_EXEC | ent[f].phase = S_EXEC2))
    endforall endforall
  endforall;

invariant "one chain head per handle"
  forall h: Handle do
    forall e: EntryId do forall f: EntryId do
      (e != f & ent[e].phase = S_WAIT & ent[f].phase = S_WAIT
       & ent[e].handle = h & ent[f].handle = h) -> !(ent[e].head & ent[f].head)
    endforall endforall
  endforall;

invariant "a waiting miss is overtaken only by operations already past the compare stage"
  overtakes <= 2;

liveness "every operation completes"
  !cmp_valid & !enc_valid & !miss_valid & forall e: EntryId do ent[e].phase = S_FREE endforall;
