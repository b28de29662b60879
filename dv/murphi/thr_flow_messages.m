-- Flow context cache and memory messages

const
  ENTRIES : 2;
  INDEXES : 3;
  SLOTS : 2;
  PACKETS : 2;
  BEATS : 4;

type
  entry_id : 0..ENTRIES-1;
  index_t : 0..INDEXES-1;
  slot_id : 0..SLOTS-1;
  beat_t : 0..BEATS-1;
  pin_t : 0..PACKETS;

  -- cache side
  entry_state_e : enum { E_FREE, E_WAIT_WB, E_FILL, E_VALID };

  entry_t : record
    state : entry_state_e;
    index : index_t;
    slot : slot_id;
    beats : beat_t;
    current : boolean;
    read_error : boolean;
    dirty : boolean;
    pins : pin_t;
  end;

  slot_t : record
    busy : boolean;
    entry : entry_id;
  end;

  wb_state_e : enum { WB_FREE, WB_QUEUED, WB_SENT };

  wb_t : record
    state : wb_state_e;
    index : index_t;
    current : boolean;
  end;

  -- memory side, one read per ARID and one write in order
  read_state_e : enum { R_IDLE, R_PENDING, R_STREAM };

  mem_read_t : record
    state : read_state_e;
    index : index_t;
    current : boolean;
    beat : beat_t;
  end;

  write_state_e : enum { W_IDLE, W_PENDING, W_RESP };

  mem_write_t : record
    state : write_state_e;
    index : index_t;
    current : boolean;
    bad : boolean;
  end;

var
  entries : array [entry_id] of entry_t;
  hand : entry_id;
  slots : array [slot_id] of slot_t;
  wb : wb_t;
  packets : pin_t;
  mem_read : array [slot_id] of mem_read_t;
  mem_write : mem_write_t;

  -- Ghost state. A copy is current when it holds the value of the last
  -- commit to its index. An index is lost after a failed write of its
  -- current value, which the design counts but cannot repair.
  mem_current : array [index_t] of boolean;
  lost : array [index_t] of boolean;

  -- One reset is taken, after which every state must still drain without
  -- one. The state after it equals the start state, so nothing is missed.
  reset_spare : boolean;

-- Idle fields
procedure clear_entry(var e : entry_t);
begin
  e.state := E_FREE;
  undefine e.index;
  undefine e.slot;
  undefine e.beats;
  undefine e.current;
  e.read_error := false;
  e.dirty := false;
  e.pins := 0;
end;

procedure clear_wb();
begin
  wb.state := WB_FREE;
  undefine wb.index;
  undefine wb.current;
end;

procedure clear_slot(s : slot_id);
begin
  slots[s].busy := false;
  undefine slots[s].entry;
end;

procedure clear_mem_read(s : slot_id);
begin
  mem_read[s].state := R_IDLE;
  undefine mem_read[s].index;
  undefine mem_read[s].current;
  undefine mem_read[s].beat;
end;

procedure clear_mem_write();
begin
  mem_write.state := W_IDLE;
  undefine mem_write.index;
  undefine mem_write.current;
  undefine mem_write.bad;
end;

-- Lookup helpers
function holds(i : index_t) : boolean;
begin
  for e : entry_id do
    if entries[e].state != E_FREE & entries[e].index = i then
      return true;
    endif;
  endfor;
  return false;
end;

function holder(i : index_t) : entry_id;
begin
  for e : entry_id do
    if entries[e].state != E_FREE & entries[e].index = i then
      return e;
    endif;
  endfor;
  error "holder of an index that no entry holds";
end;

-- Clock hand, first unpinned entry at or after the hand
function has_victim() : boolean;
begin
  for e : entry_id do
    if entries[e].pins = 0 then
      return true;
    endif;
  endfor;
  return false;
end;

function victim() : entry_id;
var
  e : entry_id;
begin
  e := hand;
  for step : entry_id do
    if entries[e].pins = 0 then
      return e;
    endif;
    e := (e + 1) % ENTRIES;
  endfor;
  error "no unpinned entry";
end;

function pin_total() : pin_t;
var
  total : 0..ENTRIES*PACKETS;
begin
  total := 0;
  for e : entry_id do
    total := total + entries[e].pins;
  endfor;
  return total;
end;

function has_free_slot() : boolean;
begin
  for s : slot_id do
    if !slots[s].busy then
      return true;
    endif;
  endfor;
  return false;
end;

function free_slot() : slot_id;
begin
  for s : slot_id do
    if !slots[s].busy then
      return s;
    endif;
  endfor;
  error "no free read slot";
end;

-- A miss must not read ahead of an unacknowledged write-back of its index
function write_back_open(i : index_t) : boolean;
begin
  return wb.state != WB_FREE & wb.index = i;
end;

-- Stall while the victim needs the busy write-back buffer or no read slot
-- is free, because lookup may not drop or reorder the packet.
function can_allocate(i : index_t) : boolean;
var
  e : entry_id;
begin
  if !has_victim() then
    return false;
  endif;
  e := victim();
  if entries[e].state = E_VALID & entries[e].dirty & wb.state != WB_FREE then
    return false;
  endif;
  return write_back_open(i) | has_free_slot();
end;

-- Issue AR with the slot as ARID
procedure issue_read(e : entry_id);
var
  s : slot_id;
begin
  s := free_slot();
  slots[s].busy := true;
  slots[s].entry := e;
  entries[e].state := E_FILL;
  entries[e].slot := s;
  entries[e].beats := 0;
  entries[e].read_error := false;

  assert mem_read[s].state = R_IDLE "AR on an ARID that is still in use";
  mem_read[s].state := R_PENDING;
  mem_read[s].index := entries[e].index;
end;

-- Mark every other copy of an index stale after a commit
procedure commit_index(i : index_t);
begin
  mem_current[i] := false;
  lost[i] := false;
  if wb.state != WB_FREE & wb.index = i then
    wb.current := false;
  endif;
  if mem_write.state = W_PENDING & mem_write.index = i then
    mem_write.current := false;
  endif;
  for s : slot_id do
    if mem_read[s].state = R_STREAM & mem_read[s].index = i then
      mem_read[s].current := false;
    endif;
  endfor;
end;

-- R beat arrives at the cache
procedure receive_r(s : slot_id; current : boolean; last : boolean; bad : boolean);
var
  e : entry_id;
begin
  assert slots[s].busy "R beat on an idle read slot";
  e := slots[s].entry;
  assert entries[e].state = E_FILL & entries[e].slot = s "R beat for an entry that is not filling";
  assert last = (entries[e].beats = BEATS - 1) "RLAST on the wrong beat";

  entries[e].read_error := entries[e].read_error | bad;
  if last then
    entries[e].state := E_VALID;
    entries[e].dirty := false;
    undefine entries[e].slot;
    undefine entries[e].beats;
    if entries[e].read_error then
      undefine entries[e].current;
    else
      entries[e].current := current;
    endif;
    clear_slot(s);
  else
    entries[e].beats := entries[e].beats + 1;
  endif;
end;

-- B arrives at the cache
procedure receive_b(bad : boolean);
begin
  assert wb.state = WB_SENT "BRESP with no write-back outstanding";
  clear_wb();
end;

-- Reset, memory contents kept
procedure reset_all();
begin
  for e : entry_id do
    clear_entry(entries[e]);
  endfor;
  hand := 0;
  for s : slot_id do
    clear_slot(s);
    clear_mem_read(s);
  endfor;
  clear_wb();
  clear_mem_write();
  packets := 0;

  -- Software clears the context region before it enables flows again,
  -- so memory becomes the reference after a reset.
  for i : index_t do
    mem_current[i] := true;
    lost[i] := false;
  endfor;
end;

startstate "reset"
  reset_all();
  reset_spare := true;
end;

-- Packet lookup, hit pins the entry
ruleset i : index_t do
  rule "lookup hit"
    packets < PACKETS & holds(i)
  ==>
  var
    e : entry_id;
  begin
    e := holder(i);
    entries[e].pins := entries[e].pins + 1;
    packets := packets + 1;
  end;
end;

-- Packet lookup, miss allocates the clock-hand victim
ruleset i : index_t do
  rule "lookup miss"
    packets < PACKETS & !holds(i) & can_allocate(i)
  ==>
  var
    e : entry_id;
    spill : boolean;
  begin
    e := victim();
    spill := entries[e].state = E_VALID & entries[e].dirty;

      assert entries[e].pins = 0 "evicting a pinned entry";
      assert entries[e].state = E_FREE | entries[e].state = E_VALID "evicting an entry that is filling";

      if spill then
        wb.state := WB_QUEUED;
        wb.index := entries[e].index;
        wb.current := entries[e].current;
      endif;

      clear_entry(entries[e]);
      entries[e].index := i;
      entries[e].pins := 1;
      packets := packets + 1;
      hand := (e + 1) % ENTRIES;

      if write_back_open(i) then
        entries[e].state := E_WAIT_WB;
      else
        issue_read(e);
      endif;
  end;
end;

-- Deferred read once the write-back of the index is acknowledged
ruleset e : entry_id do
  rule "read after write-back"
    entries[e].state = E_WAIT_WB & !write_back_open(entries[e].index) & has_free_slot()
  ==>
  begin
    issue_read(e);
  end;
end;

-- Packet end, commit or not, then unpin
ruleset e : entry_id; commit : boolean do
  rule "packet end"
    entries[e].state = E_VALID & entries[e].pins > 0
  ==>
  begin
    if commit then
      commit_index(entries[e].index);
      entries[e].current := true;
      entries[e].read_error := false;
      entries[e].dirty := true;
    endif;
    entries[e].pins := entries[e].pins - 1;
    packets := packets - 1;
  end;
end;

-- AW and four W beats from the write-back buffer, one AWID
rule "send write-back"
  wb.state = WB_QUEUED
==>
begin
  assert mem_write.state = W_IDLE "second write while one is outstanding";
  mem_write.state := W_PENDING;
  mem_write.index := wb.index;
  mem_write.current := wb.current;
  mem_write.bad := false;
  wb.state := WB_SENT;
end;

-- Memory accepts AR, data read at this point
ruleset s : slot_id do
  rule "memory reads"
    mem_read[s].state = R_PENDING
  ==>
  begin
    mem_read[s].state := R_STREAM;
    mem_read[s].current := mem_current[mem_read[s].index];
    mem_read[s].beat := 0;
  end;
end;

-- Memory returns one R beat, any slot, any order
ruleset s : slot_id; bad : boolean do
  rule "memory R beat"
    mem_read[s].state = R_STREAM
  ==>
  var
    last : boolean;
  begin
    last := mem_read[s].beat = BEATS - 1;
    receive_r(s, mem_read[s].current, last, bad);
    if last then
      clear_mem_read(s);
    else
      mem_read[s].beat := mem_read[s].beat + 1;
    endif;
  end;
end;

-- Memory applies the write, an error leaves memory unchanged
ruleset bad : boolean do
  rule "memory writes"
    mem_write.state = W_PENDING
  ==>
  begin
    if bad then
      if mem_write.current then
        lost[mem_write.index] := true;
      endif;
    else
      mem_current[mem_write.index] := mem_write.current;
    endif;
    mem_write.state := W_RESP;
    mem_write.bad := bad;
  end;
end;

rule "memory BRESP"
  mem_write.state = W_RESP
==>
begin
  receive_b(mem_write.bad);
  clear_mem_write();
end;

-- Reset of the block and its memory port together
rule "reset"
  reset_spare
==>
begin
  reset_all();
  reset_spare := false;
end;

-- Ownership
invariant "one entry per index"
  forall a : entry_id do
    forall b : entry_id do
      a = b | entries[a].state = E_FREE | entries[b].state = E_FREE |
      entries[a].index != entries[b].index
    endforall
  endforall;

invariant "pins count packets"
  packets = pin_total();

invariant "filling entries are pinned"
  forall e : entry_id do
    (entries[e].state != E_FILL & entries[e].state != E_WAIT_WB) | entries[e].pins > 0
  endforall;

invariant "read slots match filling entries"
  forall s : slot_id do
    slots[s].busy ->
      (entries[slots[s].entry].state = E_FILL & entries[slots[s].entry].slot = s)
  endforall;

invariant "no read of an index ahead of its write-back"
  forall s : slot_id do
    mem_read[s].state = R_IDLE | wb.state = WB_FREE | mem_read[s].index != wb.index
  endforall;

-- Data
invariant "cache never holds a stale context"
  forall e : entry_id do
    entries[e].state != E_VALID | entries[e].read_error |
    entries[e].current | lost[entries[e].index]
  endforall;

invariant "fills in flight carry the current context"
  forall s : slot_id do
    mem_read[s].state != R_STREAM | mem_read[s].current | lost[mem_read[s].index] |
    (slots[s].busy & entries[slots[s].entry].read_error)
  endforall;

invariant "the current context is never lost"
  forall i : index_t do
    lost[i] | mem_current[i] |
    (wb.state != WB_FREE & wb.index = i & wb.current) |
    (mem_write.state = W_PENDING & mem_write.index = i & mem_write.current) |
    (exists e : entry_id do
       entries[e].state = E_VALID & entries[e].index = i & !entries[e].read_error & entries[e].current
     endexists)
  endforall;

-- Progress
liveness "every packet leaves"
  reset_spare |
  (packets = 0 & wb.state = WB_FREE &
   forall s : slot_id do !slots[s].busy endforall);

-- Reachability
cover "miss waits for a write-back"
  exists e : entry_id do entries[e].state = E_WAIT_WB endexists;

cover "two fills interleaved"
  mem_read[0].state = R_STREAM & mem_read[1].state = R_STREAM &
  mem_read[0].beat > 0 & mem_read[1].beat > 0;

cover "fill with a read error"
  exists e : entry_id do entries[e].state = E_VALID & entries[e].read_error endexists;

cover "write error loses a context"
  exists i : index_t do lost[i] endexists;

cover "write-back and fill in flight together"
  mem_write.state != W_IDLE & exists s : slot_id do mem_read[s].state != R_IDLE endexists;
