-- Flow context pipeline, cycle by cycle

const
  ENTRIES : 2;
  INDEXES : 2;
  FLOWS : 3;
  PKTS : 3;
  SEQ : 4;
  NUMS : 4;
  MATCH_STAGES : 1;
  HEADER_KINDS : 3;
  SOURCE_CHOICES : 3 + FLOWS * SEQ * HEADER_KINDS;
  FILL_CHOICES : 9;

type
  flow_t : 0..FLOWS-1;
  index_t : 0..INDEXES-1;
  key_t : 0..1;
  seq_t : 0..SEQ-1;
  len_t : 0..2;
  num_t : 0..NUMS-1;
  tail_t : 0..NUMS;
  entry_id : 0..ENTRIES-1;
  pkt_id : 0..PKTS-1;
  count_t : 0..PKTS;
  stage_t : 1..MATCH_STAGES;

  kind_e : enum { K_PLAIN, K_SYN, K_RST };
  fm_e : enum { FM_LOOKUP1, FM_LOOKUP2, FM_RESOLVE, FM_COMMIT, FM_DONE };
  mt_e : enum { MT_NONE, MT_QUEUE, MT_FRONT, MT_PIPE };
  row_e : enum { ROW_READ_ERROR, ROW_NEW, ROW_RST, ROW_IN_ORDER, ROW_GAP,
                 ROW_EMPTY_OLD, ROW_RETRANSMIT, ROW_OVERLAP };
  ctx_state_e : enum { C_NONE, C_VALID, C_ERROR };
  entry_state_e : enum { E_FREE, E_FILL, E_VALID };

  ctx_t : record
    state : ctx_state_e;
    key : key_t;
    next : seq_t;
  end;

  packet_t : record
    flow : flow_t;
    seq : seq_t;
    len : len_t;
    kind : kind_e;
    ended : boolean;
    bad_end : boolean;
    fm : fm_e;
    hit : boolean;
    entry : entry_id;
    row : row_e;
    mt : mt_e;
    stage : stage_t;
    write_tail : boolean;
    expect_tail : tail_t;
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
  next_num : num_t;

  -- cache
  entries : array [entry_id] of entry_t;
  hand : entry_id;
  ctx_array : array [entry_id] of ctx_t;
  tail_array : array [entry_id] of tail_t;
  ctx_write : write_t;

  -- context memory
  mem_ctx : array [index_t] of ctx_t;
  mem_tail : array [index_t] of tail_t;

  -- reference state, updated in packet order at each end record
  ref_ctx : array [index_t] of ctx_t;
  ref_tail : array [index_t] of tail_t;
  ref_error : array [index_t] of boolean;

-- Flow table, two keys share index 0
function flow_index(f : flow_t) : index_t;
begin
  if f <= 1 then
    return 0;
  endif;
  return f - 1;
end;

function flow_key(f : flow_t) : key_t;
begin
  if f = 1 then
    return 1;
  endif;
  return 0;
end;

function num_of(p : pkt_id) : num_t;
begin
  return (next_num + 2 * NUMS - count + p) % NUMS;
end;

function no_ctx() : ctx_t;
var
  c : ctx_t;
begin
  c.state := C_NONE;
  undefine c.key;
  undefine c.next;
  return c;
end;

-- Serial-number arithmetic, the sign bit of the difference decides
function ahead(a : seq_t; b : seq_t) : boolean;
begin
  return (a + SEQ - b) % SEQ >= 1 & (a + SEQ - b) % SEQ < SEQ / 2;
end;

function seg_end(p : packet_t) : seq_t;
begin
  return (p.seq + p.len) % SEQ;
end;

-- Sequence table, first match decides
function classify(c : ctx_t; p : packet_t) : row_e;
begin
  if c.state = C_ERROR then
    return ROW_READ_ERROR;
  endif;
  if c.state = C_NONE then
    return ROW_NEW;
  endif;
  if c.key != flow_key(p.flow) | p.kind = K_SYN then
    return ROW_NEW;
  endif;
  if p.kind = K_RST then
    return ROW_RST;
  endif;
  if p.seq = c.next then
    return ROW_IN_ORDER;
  endif;
  if ahead(p.seq, c.next) then
    return ROW_GAP;
  endif;
  if p.len = 0 then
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

function carries(r : row_e) : boolean;
begin
  return r = ROW_IN_ORDER;
end;

-- Context after a committed packet
function applied(r : row_e; p : packet_t) : ctx_t;
var
  c : ctx_t;
begin
  if r = ROW_RST then
    return no_ctx();
  endif;
  c.state := C_VALID;
  c.key := flow_key(p.flow);
  c.next := seg_end(p);
  if r = ROW_READ_ERROR | r = ROW_NEW then
    c.next := (c.next + (p.kind = K_SYN ? 1 : 0)) % SEQ;
  endif;
  return c;
end;

-- Idle fields
procedure clear_packet(var p : packet_t);
begin
  undefine p;
end;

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

function matcher_busy() : boolean;
begin
  for p : pkt_id do
    if p < count then
      if pkts[p].mt = MT_FRONT | pkts[p].mt = MT_PIPE then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function fill_choice(code : 0..FILL_CHOICES-1; e : entry_id) : 0..2;
begin
  return (e = 0 ? code % 3 : code / 3);
end;

-- Only choices that change something, so no rule duplicates another
function useful(source : 0..SOURCE_CHOICES-1; fills : 0..FILL_CHOICES-1) : boolean;
begin
  for e : entry_id do
    if fill_choice(fills, e) != 0 & entries[e].state != E_FILL then
      return false;
    endif;
  endfor;
  if source = 1 | source = 2 then
    return count > 0 & !pkts[count - 1].ended;
  endif;
  if source >= 3 then
    return count < PKTS & (count = 0 | pkts[count - 1].ended) & !stage_busy(FM_LOOKUP1);
  endif;
  return true;
end;

-- One clock cycle. Reads see the registers and arrays as they were at the
-- start of the cycle, as a registered pipeline with 1r1w arrays would.
procedure cycle(source : 0..SOURCE_CHOICES-1; fills : 0..FILL_CHOICES-1);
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
  got : tail_t;
  want : tail_t;
  e : entry_id;
  i : index_t;
  v : entry_id;
  code : 0..SOURCE_CHOICES;
  variant : 0..HEADER_KINDS-1;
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
    if fill_choice(fills, f) != 0 then
      i := entries[f].index;
      entries[f].state := E_VALID;
      if fill_choice(fills, f) = 1 then
        ctx_array[f] := mem_ctx[i];
        tail_array[f] := mem_tail[i];
        ref_error[i] := false;
      else
        ctx_array[f] := no_ctx();
        ctx_array[f].state := C_ERROR;
        tail_array[f] := NUMS;
        ref_error[i] := true;
      endif;
    endif;
  endfor;

  -- Advance the matcher pipe and land the oldest tail write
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

  -- Finish the front packet at its last beat
  for p : pkt_id do
    if p < count then
      if pkts[p].mt = MT_FRONT & pkts[p].ended then
        pkts[p].write_tail := advances(pkts[p].row) & !pkts[p].bad_end;
        pkts[p].mt := MT_PIPE;
        pkts[p].stage := 1;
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
          if carries(pkts[p].row) then
            e := pkts[p].entry;
            got := old_tail[e];
            for q : pkt_id do
              if q < p then
                if pkts[q].mt = MT_PIPE & pkts[q].write_tail & pkts[q].entry = e then
                  got := num_of(q);
                endif;
              endif;
            endfor;

            if pkts[p].fm = FM_DONE then
              want := pkts[p].expect_tail;
            else
              for q : pkt_id do
                if q < p then
                  assert pkts[q].fm = FM_DONE "restore ahead of an older commit";
                endif;
              endfor;
              want := ref_tail[flow_index(pkts[p].flow)];
            endif;
            assert got = want "restored tail is not the one the last advancing packet wrote";
          endif;
        endif;
      endif;
    endfor;
  endif;

  -- Commit at the end record, checked against the reference
  for p : pkt_id do
    if p < count then
      if old_pkts[p].fm = FM_COMMIT & old_pkts[p].ended then
        i := flow_index(pkts[p].flow);
        if ref_error[i] then
          assert pkts[p].row = ROW_READ_ERROR "read error not reported";
        else
          assert pkts[p].row = classify(ref_ctx[i], pkts[p]) "packet classified against a stale context";
        endif;
        pkts[p].expect_tail := ref_tail[i];
        committed := true;
        if advances(pkts[p].row) & !pkts[p].bad_end then
          commit_writes := true;
          commit_entry := pkts[p].entry;
          commit_ctx := applied(pkts[p].row, pkts[p]);
          ref_ctx[i] := commit_ctx;
          ref_tail[i] := num_of(p);
          ref_error[i] := false;
        endif;
        pkts[p].fm := FM_DONE;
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

  -- Resolve the head packet once its entry is filled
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
          pkts[p].row := classify(base, pkts[p]);
          pkts[p].fm := FM_COMMIT;
          pkts[p].mt := MT_QUEUE;
        endif;
      endif;
    endif;
  endfor;

  -- Lookup second cycle, pin a hit or allocate the clock-hand victim
  for p : pkt_id do
    if p < count then
      if old_pkts[p].fm = FM_LOOKUP2 then
        i := flow_index(pkts[p].flow);
        if pkts[p].hit then
          e := pkts[p].entry;
          assert entries[e].state != E_FREE & entries[e].index = i "lookup hit on an entry of another index";
          entries[e].pins := entries[e].pins + 1;
          pkts[p].fm := FM_RESOLVE;
        elsif exists f : entry_id do entries[f].pins = 0 endexists then
          v := hand;
          while entries[v].pins != 0 do
            v := (v + 1) % ENTRIES;
          endwhile;
          assert entries[v].state != E_FILL "evicting an entry that is filling";
          assert !(ctx_write.busy & ctx_write.entry = v) "evicting an entry with a context write pending";
          if entries[v].state = E_VALID & entries[v].dirty then
            mem_ctx[entries[v].index] := ctx_array[v];
            mem_tail[entries[v].index] := tail_array[v];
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
        endif;
        undefine pkts[p].hit;
      endif;
    endif;
  endfor;

  -- Lookup first cycle, CAM compare on the index
  for p : pkt_id do
    if p < count then
      if old_pkts[p].fm = FM_LOOKUP1 & !stage_busy(FM_LOOKUP2) then
        i := flow_index(pkts[p].flow);
        pkts[p].hit := false;
        undefine pkts[p].entry;
        for f : entry_id do
          if old_entries[f].state != E_FREE & old_entries[f].index = i then
            pkts[p].hit := true;
            pkts[p].entry := f;
          endif;
        endfor;

        -- The second cycle allocates in this same cycle, so its result
        -- replaces a stale compare.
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
  if source = 1 | source = 2 then
    pkts[count - 1].ended := true;
    pkts[count - 1].bad_end := source = 2;
  elsif source >= 3 then
    code := source - 3;
    variant := code % HEADER_KINDS;
    code := code / HEADER_KINDS;
    clear_packet(pkts[count]);
    pkts[count].seq := code % SEQ;
    pkts[count].flow := code / SEQ;
    pkts[count].len := (variant = 1 ? 2 : 0);
    if variant <= 1 then
      pkts[count].kind := K_PLAIN;
    elsif variant = 2 then
      pkts[count].kind := K_SYN;
    else
      pkts[count].kind := K_RST;
    endif;
    pkts[count].ended := false;
    pkts[count].fm := FM_LOOKUP1;
    pkts[count].mt := MT_NONE;
    count := count + 1;
    next_num := (next_num + 1) % NUMS;
  endif;

  -- Drop fields no later stage reads
  for p : pkt_id do
    if p < count then
      if pkts[p].fm = FM_DONE then
        undefine pkts[p].seq;
        undefine pkts[p].len;
        undefine pkts[p].kind;
        if pkts[p].mt = MT_PIPE then
          undefine pkts[p].row;
          undefine pkts[p].bad_end;
          undefine pkts[p].expect_tail;
        elsif !carries(pkts[p].row) then
          undefine pkts[p].expect_tail;
        endif;
      endif;
    endif;
  endfor;

  -- Retire the packet that left the matcher
  if leaving then
    for p : pkt_id do
      if p + 1 < count then
        pkts[p] := pkts[p + 1];
      endif;
    endfor;
    clear_packet(pkts[count - 1]);
    count := count - 1;
  endif;
end;

startstate "reset"
  for p : pkt_id do
    clear_packet(pkts[p]);
  endfor;
  count := 0;
  next_num := 0;
  for e : entry_id do
    clear_entry(e);
  endfor;
  hand := 0;
  clear_write();
  for i : index_t do
    mem_ctx[i] := no_ctx();
    mem_tail[i] := NUMS;
    ref_ctx[i] := no_ctx();
    ref_tail[i] := NUMS;
    ref_error[i] := false;
  endfor;
end;

ruleset source : 0..SOURCE_CHOICES-1; fills : 0..FILL_CHOICES-1 do
  rule "cycle"
    useful(source, fills)
  ==>
  begin
    cycle(source, fills);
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
     entries[pkts[p].entry].index = flow_index(pkts[p].flow))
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
cover "read error row" exists p : pkt_id do p < count & pkts[p].fm = FM_DONE & pkts[p].mt != MT_PIPE & pkts[p].row = ROW_READ_ERROR endexists;
cover "new flow row" exists p : pkt_id do p < count & pkts[p].fm = FM_DONE & pkts[p].mt != MT_PIPE & pkts[p].row = ROW_NEW endexists;
cover "reset row" exists p : pkt_id do p < count & pkts[p].fm = FM_DONE & pkts[p].mt != MT_PIPE & pkts[p].row = ROW_RST endexists;
cover "in-order row" exists p : pkt_id do p < count & pkts[p].fm = FM_DONE & pkts[p].mt != MT_PIPE & pkts[p].row = ROW_IN_ORDER endexists;
cover "gap row" exists p : pkt_id do p < count & pkts[p].fm = FM_DONE & pkts[p].mt != MT_PIPE & pkts[p].row = ROW_GAP endexists;
cover "empty old segment row" exists p : pkt_id do p < count & pkts[p].fm = FM_DONE & pkts[p].mt != MT_PIPE & pkts[p].row = ROW_EMPTY_OLD endexists;
cover "retransmission row" exists p : pkt_id do p < count & pkts[p].fm = FM_DONE & pkts[p].mt != MT_PIPE & pkts[p].row = ROW_RETRANSMIT endexists;
cover "overlap row" exists p : pkt_id do p < count & pkts[p].fm = FM_DONE & pkts[p].mt != MT_PIPE & pkts[p].row = ROW_OVERLAP endexists;

cover "resolve behind a commit of the same entry"
  count >= 2 & pkts[0].fm = FM_COMMIT & pkts[1].fm = FM_RESOLVE & pkts[0].entry = pkts[1].entry &
  entries[pkts[1].entry].state = E_VALID;

cover "dirty eviction"
  exists i : index_t do mem_ctx[i].state = C_VALID endexists;
