-- Flow context pipeline, cycle by cycle

const
  ENTRIES : 2;
  INDEXES : 3;
  PKTS : 3;
  SEQ : 2;
  NUMS : PKTS;
  MATCH_STAGES : 1;
  FILL_CHOICES : 4;

type
  index_t : scalarset(INDEXES);
  seq_t : 0..SEQ-1;
  num_t : 0..NUMS-1;
  tail_t : 0..NUMS;
  entry_id : 0..ENTRIES-1;
  pkt_id : 0..PKTS-1;
  count_t : 0..PKTS;
  stage_t : 1..MATCH_STAGES;

  source_e : enum { S_IDLE, S_HEADER, S_END };
  fm_e : enum { FM_LOOKUP1, FM_LOOKUP2, FM_RESOLVE, FM_COMMIT, FM_DONE };
  mt_e : enum { MT_NONE, MT_QUEUE, MT_FRONT, MT_PIPE };
  row_e : enum { ROW_NEW, ROW_IN_ORDER, ROW_GAP, ROW_EMPTY_OLD, ROW_RETRANSMIT,
                 ROW_OVERLAP };
  entry_state_e : enum { E_FREE, E_FILL, E_VALID };

  ctx_t : record
    valid : boolean;
    next : seq_t;
  end;

  -- Header fields live until resolve, the row until the matcher front
  packet_t : record
    index : index_t;
    seq : seq_t;
    syn : boolean;
    ended : boolean;
    bad_end : boolean;
    fm : fm_e;
    hit : boolean;
    entry : entry_id;
    advance : boolean;
    carry : boolean;
    next_after : seq_t;
    expect_tail : tail_t;
    mt : mt_e;
    stage : stage_t;
    write_tail : boolean;
  end;

  entry_t : record
    state : entry_state_e;
    index : index_t;
    pins : count_t;
    dirty : boolean;
  end;

  write_t : record
    busy : boolean;
    entry : entry_id;
    ctx : ctx_t;
  end;

var
  -- packets in flight, oldest first
  pkts : array [pkt_id] of packet_t;
  count : count_t;
  sent : count_t;

  -- cache
  entries : array [entry_id] of entry_t;
  hand : entry_id;
  ctx_array : array [entry_id] of ctx_t;
  tail_array : array [entry_id] of tail_t;
  ctx_write : write_t;

  -- Reference state, updated in packet order at each end record. Memory
  -- holds the reference of an index while mem_current is set. A tail of
  -- NUMS is older than every packet in flight.
  ref_ctx : array [index_t] of ctx_t;
  ref_tail : array [index_t] of tail_t;
  mem_current : array [index_t] of boolean;

-- Packets are numbered in arrival order
function num_of(p : pkt_id) : num_t;
begin
  return sent - count + p;
end;

function no_ctx() : ctx_t;
var
  c : ctx_t;
begin
  c.valid := false;
  undefine c.next;
  return c;
end;

-- Serial-number arithmetic, the sign bit of the difference decides
function ahead(a : seq_t; b : seq_t) : boolean;
begin
  return (a + SEQ - b) % SEQ >= 1 & (a + SEQ - b) % SEQ < SEQ / 2;
end;

-- A SYN carries no payload, any other segment one byte
function seg_len(p : packet_t) : 0..1;
begin
  return (p.syn ? 0 : 1);
end;

function seg_end(p : packet_t) : seq_t;
begin
  return (p.seq + seg_len(p)) % SEQ;
end;

-- Sequence table, first match decides
function classify(c : ctx_t; p : packet_t) : row_e;
begin
  if !c.valid | p.syn then
    return ROW_NEW;
  endif;
  if p.seq = c.next then
    return ROW_IN_ORDER;
  endif;
  if ahead(p.seq, c.next) then
    return ROW_GAP;
  endif;
  if seg_len(p) = 0 then
    return ROW_EMPTY_OLD;
  endif;
  if !ahead(seg_end(p), c.next) then
    return ROW_RETRANSMIT;
  endif;
  return ROW_OVERLAP;
end;

function advances(r : row_e) : boolean;
begin
  return r != ROW_EMPTY_OLD & r != ROW_RETRANSMIT;
end;

-- Context after a committed packet
function applied(r : row_e; p : packet_t) : ctx_t;
var
  c : ctx_t;
begin
  c.valid := true;
  c.next := seg_end(p);
  if r = ROW_NEW & p.syn then
    c.next := (c.next + 1) % SEQ;
  endif;
  return c;
end;

-- Idle fields
procedure clear_entry(e : entry_id);
begin
  entries[e].state := E_FREE;
  undefine entries[e].index;
  entries[e].pins := 0;
  entries[e].dirty := false;
  undefine ctx_array[e];
  undefine tail_array[e];
end;

procedure clear_write();
begin
  ctx_write.busy := false;
  undefine ctx_write.entry;
  undefine ctx_write.ctx;
end;

function stage_busy(f : fm_e) : boolean;
begin
  for p : pkt_id do
    if p < count then
      if pkts[p].fm = f then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- The youngest packet still waits for its end record
function open_packet() : boolean;
begin
  if count = 0 then
    return false;
  endif;
  if pkts[count - 1].mt = MT_PIPE then
    return false;
  endif;
  return !pkts[count - 1].ended;
end;

function fills_entry(code : 0..FILL_CHOICES-1; e : entry_id) : boolean;
begin
  return (code / (e = 0 ? 1 : 2)) % 2 = 1;
end;

-- The first lookup cycle frees up in this cycle unless the second one stalls
function lookup1_frees() : boolean;
begin
  for p : pkt_id do
    if p < count then
      if pkts[p].fm = FM_LOOKUP2 & !pkts[p].hit then
        return exists e : entry_id do entries[e].pins = 0 endexists;
      endif;
    endif;
  endfor;
  return true;
end;

-- Only choices that change something, so no rule duplicates another
function useful(source : source_e; fills : 0..FILL_CHOICES-1) : boolean;
begin
  for e : entry_id do
    if fills_entry(fills, e) & entries[e].state != E_FILL then
      return false;
    endif;
  endfor;
  switch source
  case S_END: return open_packet();
  case S_HEADER: return sent < PKTS & !open_packet() & lookup1_frees();
  else return count > 0;
  endswitch;
end;

-- One clock cycle. Reads see the registers and arrays as they were at the
-- start of the cycle, as a registered pipeline with 1r1w arrays would.
procedure cycle(source : source_e; header : packet_t; bad : boolean; fills : 0..FILL_CHOICES-1);
var
  old_entries : array [entry_id] of entry_t;
  old_ctx : array [entry_id] of ctx_t;
  old_tail : array [entry_id] of tail_t;
  old_write : write_t;
  old_pkts : array [pkt_id] of packet_t;
  leaving : boolean;
  moved : boolean;
  committed : boolean;
  commit_writes : boolean;
  commit_entry : entry_id;
  commit_ctx : ctx_t;
  allocated : boolean;
  alloc_entry : entry_id;
  alloc_index : index_t;
  base : ctx_t;
  row : row_e;
  got : tail_t;
  e : entry_id;
  i : index_t;
  v : entry_id;
begin
  old_entries := entries;
  old_ctx := ctx_array;
  old_tail := tail_array;
  old_write := ctx_write;
  old_pkts := pkts;
  leaving := false;
  committed := false;
  commit_writes := false;
  allocated := false;
  undefine commit_entry;
  undefine commit_ctx;
  undefine alloc_entry;
  undefine alloc_index;

  -- Complete fills, any order
  for f : entry_id do
    if fills_entry(fills, f) then
      i := entries[f].index;
      assert mem_current[i] "fill reads a stale context";
      entries[f].state := E_VALID;
      ctx_array[f] := ref_ctx[i];
      tail_array[f] := ref_tail[i];
    endif;
  endfor;

  -- Land the oldest release, with its tail when the write bit is set
  for p : pkt_id do
    if p < count then
      if pkts[p].mt = MT_PIPE then
        if pkts[p].stage = MATCH_STAGES then
          assert p = 0 "packet leaves ahead of an older one";
          assert pkts[p].fm = FM_DONE "packet leaves before its commit";
          e := pkts[p].entry;
          if pkts[p].write_tail then
            tail_array[e] := num_of(p);
            entries[e].dirty := true;
          endif;
          entries[e].pins := entries[e].pins - 1;
          leaving := true;
        else
          pkts[p].stage := pkts[p].stage + 1;
        endif;
      endif;
    endif;
  endfor;

  -- Send the release of the front packet at its last beat
  for p : pkt_id do
    if p < count then
      if pkts[p].mt = MT_FRONT & pkts[p].ended then
        pkts[p].write_tail := pkts[p].advance & !pkts[p].bad_end;
        pkts[p].mt := MT_PIPE;
        pkts[p].stage := 1;
        undefine pkts[p].advance;
        undefine pkts[p].bad_end;
        undefine pkts[p].ended;
      endif;
    endif;
  endfor;

  -- Start the next packet and restore its tail
  moved := false;
  if !exists p : pkt_id do p < count & pkts[p].mt = MT_FRONT endexists then
    for p : pkt_id do
      if p < count & !moved then
        if pkts[p].mt = MT_QUEUE then
          moved := true;
          pkts[p].mt := MT_FRONT;
          undefine pkts[p].stage;
          if pkts[p].carry then
            e := pkts[p].entry;
            got := old_tail[e];
            for q : pkt_id do
              if q < p then
                if pkts[q].mt = MT_PIPE & pkts[q].write_tail & pkts[q].entry = e then
                  got := num_of(q);
                endif;
              endif;
            endfor;
            assert got = pkts[p].expect_tail "restored tail is not the one the last advancing packet wrote";
          endif;
          undefine pkts[p].carry;
          undefine pkts[p].expect_tail;
        endif;
      endif;
    endfor;
  endif;

  -- Commit at the end record
  for p : pkt_id do
    if p < count then
      if old_pkts[p].fm = FM_COMMIT & old_pkts[p].ended then
        i := pkts[p].index;
        committed := true;
        if old_pkts[p].advance & !old_pkts[p].bad_end then
          commit_writes := true;
          commit_entry := pkts[p].entry;
          commit_ctx.valid := true;
          commit_ctx.next := old_pkts[p].next_after;
          ref_ctx[i] := commit_ctx;
          ref_tail[i] := num_of(p);
          mem_current[i] := false;
        endif;
        pkts[p].fm := FM_DONE;
        undefine pkts[p].next_after;
      endif;
    endif;
  endfor;

  -- Land the previous commit in the context array
  if old_write.busy then
    ctx_array[old_write.entry] := old_write.ctx;
    entries[old_write.entry].dirty := true;
  endif;
  if commit_writes then
    ctx_write.busy := true;
    ctx_write.entry := commit_entry;
    ctx_write.ctx := commit_ctx;
  else
    clear_write();
  endif;

  -- Resolve the head packet once its entry is filled, checked against the reference
  moved := false;
  for p : pkt_id do
    if p < count & !moved then
      if old_pkts[p].fm = FM_RESOLVE then
        moved := true;
        e := pkts[p].entry;
        if old_entries[e].state = E_VALID &
           (committed | !exists q : pkt_id do q < count & old_pkts[q].fm = FM_COMMIT endexists) then
          base := old_ctx[e];
          if old_write.busy & old_write.entry = e then
            base := old_write.ctx;
          endif;
          if commit_writes & commit_entry = e then
            base := commit_ctx;
          endif;
          row := classify(base, pkts[p]);

          i := pkts[p].index;
          for q : pkt_id do
            if q < p then
              assert pkts[q].fm = FM_DONE "resolve ahead of an older commit";
            endif;
          endfor;
          assert row = classify(ref_ctx[i], pkts[p]) "packet classified against a stale context";

          pkts[p].advance := advances(row);
          pkts[p].carry := row = ROW_IN_ORDER;
          if advances(row) then
            base := applied(row, pkts[p]);
            pkts[p].next_after := base.next;
          endif;
          if row = ROW_IN_ORDER then
            pkts[p].expect_tail := ref_tail[i];
          endif;
          pkts[p].fm := FM_COMMIT;
          pkts[p].mt := MT_QUEUE;
          undefine pkts[p].seq;
          undefine pkts[p].syn;
        endif;
      endif;
    endif;
  endfor;

  -- Lookup second cycle, pin a hit or allocate the clock-hand victim
  for p : pkt_id do
    if p < count then
      if old_pkts[p].fm = FM_LOOKUP2 then
        i := pkts[p].index;
        if pkts[p].hit then
          e := pkts[p].entry;
          assert entries[e].state != E_FREE & entries[e].index = i "lookup hit on an entry of another index";
          entries[e].pins := entries[e].pins + 1;
          pkts[p].fm := FM_RESOLVE;
          undefine pkts[p].hit;
        elsif exists f : entry_id do entries[f].pins = 0 endexists then
          v := hand;
          while entries[v].pins != 0 do
            v := (v + 1) % ENTRIES;
          endwhile;
          assert entries[v].state != E_FILL "evicting an entry that is filling";
          assert !(ctx_write.busy & ctx_write.entry = v) "evicting an entry with a context write pending";

          -- Write back the victim, which must hold the reference
          if entries[v].state = E_VALID then
            i := entries[v].index;
            if entries[v].dirty then
              assert ctx_array[v] = ref_ctx[i] & tail_array[v] = ref_tail[i] "write-back of a stale context";
              mem_current[i] := true;
            else
              assert mem_current[i] "clean eviction drops a commit";
            endif;
            ref_tail[i] := NUMS;
            i := pkts[p].index;
          endif;

          clear_entry(v);
          entries[v].state := E_FILL;
          entries[v].index := i;
          entries[v].pins := 1;
          hand := (v + 1) % ENTRIES;
          allocated := true;
          alloc_entry := v;
          alloc_index := i;
          pkts[p].entry := v;
          pkts[p].fm := FM_RESOLVE;
          undefine pkts[p].hit;
        endif;
      endif;
    endif;
  endfor;

  -- Lookup first cycle, CAM compare on the index
  for p : pkt_id do
    if p < count then
      if old_pkts[p].fm = FM_LOOKUP1 & !stage_busy(FM_LOOKUP2) then
        i := pkts[p].index;
        pkts[p].hit := false;
        undefine pkts[p].entry;
        for f : entry_id do
          if old_entries[f].state != E_FREE & old_entries[f].index = i then
            pkts[p].hit := true;
            pkts[p].entry := f;
          endif;
        endfor;

        -- Take the allocation of this cycle over the stale compare
        if allocated then
          if alloc_index = i then
            pkts[p].hit := true;
            pkts[p].entry := alloc_entry;
          elsif pkts[p].hit & pkts[p].entry = alloc_entry then
            pkts[p].hit := false;
            undefine pkts[p].entry;
          endif;
        endif;
        pkts[p].fm := FM_LOOKUP2;
      endif;
    endif;
  endfor;

  -- Source, a header record or the end record of the youngest packet
  if source = S_END then
    pkts[count - 1].ended := true;
    pkts[count - 1].bad_end := bad;
  elsif source = S_HEADER then
    pkts[count] := header;
    pkts[count].fm := FM_LOOKUP1;
    pkts[count].mt := MT_NONE;
    count := count + 1;
    sent := sent + 1;
  endif;

  -- Retire the packet whose release landed
  if leaving then
    for p : pkt_id do
      if p + 1 < count then
        pkts[p] := pkts[p + 1];
      endif;
    endfor;
    undefine pkts[count - 1];
    count := count - 1;
  endif;
end;

-- Start with two dirty indexes cached, so the third one evicts
procedure start(dirty : boolean);
var
  e : 0..ENTRIES;
begin
  undefine pkts;
  count := 0;
  sent := 0;
  hand := 0;
  clear_write();
  e := 0;
  for i : index_t do
    ref_tail[i] := NUMS;
    mem_current[i] := true;
    if e < ENTRIES then
      ref_ctx[i].valid := true;
      ref_ctx[i].next := 0;
      entries[e].state := E_VALID;
      entries[e].index := i;
      entries[e].pins := 0;
      entries[e].dirty := dirty;
      ctx_array[e] := ref_ctx[i];
      tail_array[e] := NUMS;
      mem_current[i] := !dirty;
      e := e + 1;
    else
      ref_ctx[i] := no_ctx();
    endif;
  endfor;
end;

startstate "cache full"
  start(true);
end;

-- The run ends once every packet has left, then starts again
rule "next run"
  sent = PKTS & count = 0
==>
begin
  start(true);
end;

ruleset fills : 0..FILL_CHOICES-1 do
  rule "idle cycle"
    useful(S_IDLE, fills)
  ==>
  var
    header : packet_t;
  begin
    undefine header;
    cycle(S_IDLE, header, false, fills);
  end;
end;

-- A short packet brings its end record with the header
ruleset i : index_t; seq : seq_t; syn : boolean; short : boolean; bad : boolean;
        fills : 0..FILL_CHOICES-1 do
  rule "header record"
    useful(S_HEADER, fills) & (short | !bad)
  ==>
  var
    header : packet_t;
  begin
    undefine header;
    header.index := i;
    header.seq := seq;
    header.syn := syn;
    header.ended := short;
    if short then
      header.bad_end := bad;
    endif;
    cycle(S_HEADER, header, false, fills);
  end;
end;

ruleset bad : boolean; fills : 0..FILL_CHOICES-1 do
  rule "end record"
    useful(S_END, fills)
  ==>
  var
    header : packet_t;
  begin
    undefine header;
    cycle(S_END, header, bad, fills);
  end;
end;

-- Ownership
invariant "one entry per index"
  forall a : entry_id do
    forall b : entry_id do
      a = b | entries[a].state = E_FREE | entries[b].state = E_FREE |
      entries[a].index != entries[b].index
    endforall
  endforall;

function pins_held(e : entry_id) : count_t;
var
  n : count_t;
begin
  n := 0;
  for p : pkt_id do
    if p < count then
      if pkts[p].fm != FM_LOOKUP1 & pkts[p].fm != FM_LOOKUP2 & pkts[p].entry = e then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

invariant "pins count the packets on each entry"
  forall e : entry_id do entries[e].pins = pins_held(e) endforall;

invariant "packets hold the entry of their own index"
  forall p : pkt_id do
    p >= count | pkts[p].fm = FM_LOOKUP1 | pkts[p].fm = FM_LOOKUP2 |
    (entries[pkts[p].entry].state != E_FREE &
     entries[pkts[p].entry].index = pkts[p].index)
  endforall;

invariant "pending context writes are pinned"
  !ctx_write.busy | entries[ctx_write.entry].pins > 0;

-- Order
function fm_rank(f : fm_e) : 0..4;
begin
  switch f
  case FM_LOOKUP1: return 0;
  case FM_LOOKUP2: return 1;
  case FM_RESOLVE: return 2;
  case FM_COMMIT: return 3;
  else return 4;
  endswitch;
end;

function mt_rank(p : packet_t) : 0..3 + MATCH_STAGES;
begin
  switch p.mt
  case MT_NONE: return 0;
  case MT_QUEUE: return 1;
  case MT_FRONT: return 2;
  else return 2 + p.stage;
  endswitch;
end;

invariant "packets stay in order"
  forall a : pkt_id do
    forall b : pkt_id do
      a >= b | b >= count |
      (fm_rank(pkts[a].fm) >= fm_rank(pkts[b].fm) &
       (mt_rank(pkts[a]) > mt_rank(pkts[b]) | mt_rank(pkts[b]) <= 1))
    endforall
  endforall;

-- Progress
liveness "every packet leaves"
  count = 0;

-- Reachability
cover "restore over another flow from a release that lands with it"
  count = 3 & pkts[0].mt = MT_PIPE & pkts[0].write_tail &
  pkts[1].mt = MT_FRONT & pkts[1].ended & pkts[2].mt = MT_QUEUE & pkts[2].carry &
  pkts[2].entry = pkts[0].entry & pkts[1].entry != pkts[2].entry;

cover "retransmission classified"
  exists p : pkt_id do p < count & pkts[p].fm = FM_COMMIT & !pkts[p].advance endexists;

cover "resolve behind a commit of the same entry"
  count >= 2 & pkts[0].fm = FM_COMMIT & pkts[1].fm = FM_RESOLVE & pkts[0].entry = pkts[1].entry &
  entries[pkts[1].entry].state = E_VALID;

cover "committed context written back"
  exists i : index_t do
    ref_ctx[i].valid & ref_ctx[i].next != 0 &
    forall e : entry_id do entries[e].state = E_FREE | entries[e].index != i endforall
  endexists;
