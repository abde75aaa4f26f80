const
  PACKETS: 3;
  QUADS: 2;                    -- quads per packet, as at 4x MSAA
  TAGS: 3;
  RECORDS: 2;                  -- visit records
  EARLY_DEPTH: 1;
  RELEASE_DEPTH: 2;            -- release queue, counting M and F
  OUT_DEPTH: 1;
  REQ_DEPTH: 2;
  COUNT_MOD: 4;                -- RL and RO wrap here, above the release credit

  -- PROTOCOL CHOICES
  -- The shipped values are the rules of the scoreboard note. Each other value
  -- reproduces one counterexample listed in the model notes.
  W_BYPASS: true;              -- conflict and tail see the entry in W
  S_BYPASS: true;              -- conflict sees the packet in S
  LINK_RELEASE_CHECK: true;    -- W does not link a tail released in the same cycle
  RETURN_RELEASE_CHECK: true;  -- P chains a successor that returns in the cycle of the release
  MERGE_RL_WITH_P: true;       -- early rl counts the release in P of the same cycle
  VISIT_RELEASE_IN_R: true;    -- early last packet sees the release in P of the same cycle
  FREED_TAG_WAIT: true;        -- a released tag can be allocated from the next cycle
  EARLY_WAITS_FOR_TAG: true;   -- early packet may wait behind a late one (false needs RECORDS 1)

type
  pkt_t: 0..PACKETS-1;
  pcount_t: 0..PACKETS;
  quad_t: 0..QUADS-1;
  tag_t: 0..TAGS-1;
  tcount_t: 0..TAGS;
  rec_t: 0..RECORDS-1;
  pslot_t: 0..1;
  seq_t: 0..COUNT_MOD-1;
  qcount_t: 0..PACKETS*QUADS;
  mask_t: array [quad_t] of boolean;
  vector_t: array [tag_t] of boolean;

  -- Stimulus and the datapath's view of each packet
  packet_rec: record
    late: boolean;             -- draw with late Z, else a draw tested early
    pslot: pslot_t;
    coverage: mask_t;
    last: boolean;
    visit: pcount_t;
    split: boolean;            -- routed into S
    landed: mask_t;            -- quads tested by the datapath
    early_landed: boolean;
    keep: mask_t;              -- return coverage kept, set at the return
  end;

  entry_rec: record
    valid: boolean;
    key: pslot_t;
    quad: quad_t;
    tail: boolean;
    returned: boolean;
    waiting: boolean;
    has_succ: boolean;
    succ: tag_t;
    visit: rec_t;
  end;

  payload_rec: record
    pkt: pkt_t;
    quad: quad_t;
  end;

  retbuf_rec: record
    pkt: pkt_t;
    quad: quad_t;
    keep: boolean;
  end;

  -- Request toward the datapath
  ds_rec: record
    is_quad: boolean;
    pkt: pkt_t;
    quad: quad_t;              -- request quad, from the payload RAM
    ret_pkt: pkt_t;            -- owner of the return buffer data
    ret_quad: quad_t;
    keep: boolean;
    release_tile: boolean;
  end;

  early_rec: record
    pkt: pkt_t;
    rl: seq_t;
    release_tile: boolean;
  end;

  visit_rec: record
    busy: boolean;
    count: qcount_t;
    last_seen: boolean;
  end;

  ready_rec: record
    tag: tag_t;
    visit: rec_t;              -- copied beside the tag at the push
  end;

  shreq_rec: record
    tag: tag_t;
    pkt: pkt_t;
    quad: quad_t;
  end;

var
  -- RASTERIZER
  packets: array [pkt_t] of packet_rec;
  next_pkt: pcount_t;          -- packets offered so far
  in_valid: boolean;
  visits: pcount_t;            -- visits opened so far
  visit_open: boolean;
  visit_late: boolean;
  visit_slots: array [pslot_t] of boolean;

  -- LOOKUP PIPELINE
  c_valid: boolean;
  c_pkt: pkt_t;
  r_valid: boolean;
  r_pkt: pkt_t;
  r_vec: vector_t;
  s_valid: boolean;
  s_pkt: pkt_t;
  s_vec: vector_t;
  s_left: mask_t;
  s_rec: rec_t;
  w_valid: boolean;
  w_tag: tag_t;
  w_pkt: pkt_t;
  w_quad: quad_t;
  w_has_tail: boolean;
  w_tail: tag_t;
  w_tail_use: payload_rec;     -- quad the tail named when S found it
  w_visit: rec_t;

  -- ENTRY TABLE
  entries: array [tag_t] of entry_rec;
  fresh: tcount_t;             -- tags handed out by the counter
  freed: array [tag_t] of tag_t;
  freed_count: tcount_t;
  readyq: array [tag_t] of ready_rec;
  ready_count: tcount_t;
  head_valid: boolean;         -- registered ready-queue head
  head: ready_rec;
  chain_valid: boolean;
  chain: ready_rec;
  payload: array [tag_t] of payload_rec;
  retbuf: array [tag_t] of retbuf_rec;

  -- VISIT RECORDS
  records: array [rec_t] of visit_rec;
  open_valid: boolean;         -- open visit has a record
  open_rec: rec_t;

  -- RELEASE DATAPATH AND MERGE
  m_valid: boolean;
  m_item: ds_rec;
  f_valid: boolean;
  f_item: ds_rec;
  relq: array [0..RELEASE_DEPTH-1] of ds_rec;
  relq_count: 0..RELEASE_DEPTH;
  earlyq: array [0..EARLY_DEPTH-1] of early_rec;
  early_count: 0..EARLY_DEPTH;
  outq: array [0..OUT_DEPTH-1] of ds_rec;
  out_count: 0..OUT_DEPTH;
  rl: seq_t;
  ro: seq_t;

  -- SHADER
  reqq: array [0..REQ_DEPTH-1] of shreq_rec;
  req_count: 0..REQ_DEPTH;
  held: array [tag_t] of boolean;
  held_req: array [tag_t] of payload_rec;

  -- DATAPATH
  releases: array [boolean] of pcount_t;  -- tile releases per draw, by late flag
  last_early: pcount_t;        -- one past the last early packet tested

-- HELPERS

function key_of(p: pkt_t): pslot_t;
begin
  return packets[p].pslot;
end;

function covered(p: pkt_t): boolean;
begin
  return exists q: quad_t do packets[p].coverage[q] endexists;
end;

function cover_count(p: pkt_t): qcount_t;
var n: qcount_t;
begin
  n := 0;
  for q: quad_t do
    if packets[p].coverage[q] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function seq_next(v: seq_t): seq_t;
begin
  return (v + 1) % COUNT_MOD;
end;

function seq_distance(from: seq_t; upto: seq_t): seq_t;
begin
  return (upto + COUNT_MOD - from) % COUNT_MOD;
end;

-- The packet slot of p has a quad outstanding or about to be allocated.
function depends(p: pkt_t): boolean;
begin
  return (exists t: tag_t do entries[t].valid & entries[t].key = key_of(p) endexists)
         | (w_valid & key_of(w_pkt) = key_of(p))
         | (s_valid & key_of(s_pkt) = key_of(p))
         | (r_valid & key_of(r_pkt) = key_of(p) & packets[r_pkt].late & covered(r_pkt));
end;

-- Every covered quad of the packet has been tested.
function packet_done(p: pkt_t): boolean;
begin
  if packets[p].early_landed then
    return true;
  endif;
  return covered(p) & packets[p].split
         & forall q: quad_t do
             !packets[p].coverage[q] | packets[p].landed[q]
           endforall;
end;

-- Visits of one draw whose packets have all been tested.
function visits_done(late: boolean): pcount_t;
var n: pcount_t; complete: boolean; seen: boolean;
begin
  n := 0;
  for v: pkt_t do
    complete := true;
    seen := false;
    for p: pkt_t do
      if p < next_pkt & packets[p].visit = v then
        if packets[p].late != late then
          complete := false;
        endif;
        if !packet_done(p) then
          complete := false;
        endif;
        if packets[p].last then
          seen := true;
        endif;
      endif;
    endfor;
    if complete & seen then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function visits_of(late: boolean): pcount_t;
var n: pcount_t;
begin
  n := 0;
  for p: pkt_t do
    if p < next_pkt & packets[p].last & packets[p].late = late then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function tags_in_flight(): tcount_t;
var n: tcount_t;
begin
  n := 0;
  for t: tag_t do
    if entries[t].valid then
      n := n + 1;
    endif;
  endfor;
  if w_valid then
    n := n + 1;
  endif;
  return n;
end;

function ready_ok(r: ready_rec): boolean;
begin
  return entries[r.tag].valid & entries[r.tag].returned & !entries[r.tag].waiting
         & entries[r.tag].visit = r.visit;
end;

function work_done(): boolean;
begin
  return next_pkt = PACKETS & !in_valid & !c_valid & !r_valid & !s_valid & !w_valid
         & tags_in_flight() = 0 & !m_valid & !f_valid & relq_count = 0
         & early_count = 0 & out_count = 0 & req_count = 0
         & (forall p: pkt_t do packet_done(p) endforall)
         & releases[true] = visits_of(true) & releases[false] = visits_of(false);
end;

-- Quad q of packet p reaches the datapath.
procedure land_quad(p: pkt_t; q: quad_t);
begin
  if packets[p].landed[q] then
    error "quad tested twice";
  endif;
  for j: pkt_t do
    if j < p & packets[j].pslot = packets[p].pslot & packets[j].coverage[q]
       & !packets[j].landed[q] then
      error "position updated out of primitive order";
    endif;
  endfor;
  packets[p].landed[q] := true;
end;

procedure land(d: ds_rec);
var late: boolean;
begin
  if d.is_quad then
    if !packets[d.pkt].split | !packets[d.pkt].coverage[d.quad] then
      error "released a quad that was never requested";
    endif;
    if d.ret_pkt != d.pkt | d.ret_quad != d.quad then
      error "return buffer data belongs to another quad";
    endif;
    if d.keep != packets[d.pkt].keep[d.quad] then
      error "result coverage differs from the return";
    endif;
    land_quad(d.pkt, d.quad);
    undefine packets[d.pkt].keep[d.quad];
  else
    if packets[d.pkt].split then
      error "split packet also sent early";
    endif;
    if d.pkt + 1 <= last_early then
      error "early results out of packet order";
    endif;
    last_early := d.pkt + 1;
    for q: quad_t do
      if packets[d.pkt].coverage[q] then
        land_quad(d.pkt, q);
      endif;
    endfor;
    packets[d.pkt].early_landed := true;
  endif;
  if d.release_tile then
    late := packets[d.pkt].late;
    if releases[late] >= visits_done(late) then
      error "tile released before its visit was tested";
    endif;
    releases[late] := releases[late] + 1;
  endif;
end;

-- START

startstate "reset"
begin
  undefine packets;
  for p: pkt_t do
    packets[p].split := false;
    packets[p].early_landed := false;
    for q: quad_t do
      packets[p].landed[q] := false;
    endfor;
  endfor;
  next_pkt := 0;
  in_valid := false;
  visits := 0;
  visit_open := false;
  undefine visit_late;
  for s: pslot_t do
    visit_slots[s] := false;
  endfor;

  c_valid := false;
  undefine c_pkt;
  r_valid := false;
  undefine r_pkt;
  undefine r_vec;
  s_valid := false;
  undefine s_pkt;
  undefine s_vec;
  undefine s_left;
  undefine s_rec;
  w_valid := false;
  undefine w_tag;
  undefine w_pkt;
  undefine w_quad;
  undefine w_has_tail;
  undefine w_tail;
  undefine w_tail_use;
  undefine w_visit;

  undefine entries;
  for t: tag_t do
    entries[t].valid := false;
  endfor;
  fresh := 0;
  undefine freed;
  freed_count := 0;
  undefine readyq;
  ready_count := 0;
  head_valid := false;
  undefine head;
  chain_valid := false;
  undefine chain;
  undefine payload;
  undefine retbuf;

  undefine records;
  for r: rec_t do
    records[r].busy := false;
  endfor;
  open_valid := false;
  undefine open_rec;

  m_valid := false;
  undefine m_item;
  f_valid := false;
  undefine f_item;
  undefine relq;
  relq_count := 0;
  undefine earlyq;
  early_count := 0;
  undefine outq;
  out_count := 0;
  rl := 0;
  ro := 0;

  undefine reqq;
  req_count := 0;
  for t: tag_t do
    held[t] := false;
  endfor;
  undefine held_req;

  releases[false] := 0;
  releases[true] := 0;
  last_early := 0;
end;

-- RASTERIZER

-- A late draw uses packet slot 0 only, so its quads sit on two positions.
ruleset late: boolean; slot: pslot_t; c0: boolean; c1: boolean; last: boolean do
  rule "offer packet"
    next_pkt < PACKETS & !in_valid
    & (!late | slot = 0)
    & (!visit_open | (visit_late = late & !visit_slots[slot]))
    & (last | (next_pkt < PACKETS - 1 & !late
               & exists s: pslot_t do s != slot & !visit_slots[s] endexists))
  ==>
  begin
    packets[next_pkt].late := late;
    packets[next_pkt].pslot := slot;
    packets[next_pkt].coverage[0] := c0;
    packets[next_pkt].coverage[1] := c1;
    packets[next_pkt].last := last;
    packets[next_pkt].visit := visits;
    if last then
      visits := visits + 1;
      visit_open := false;
      undefine visit_late;
      for s: pslot_t do
        visit_slots[s] := false;
      endfor;
    else
      visit_open := true;
      visit_late := late;
      visit_slots[slot] := true;
    endif;
    next_pkt := next_pkt + 1;
    in_valid := true;
  end;
endruleset;

-- CLOCK

-- One rule firing is one clock. The parameters are the inputs of the cycle:
-- a shader return (ret = TAGS for none) with its coverage kept or discarded,
-- the shader request ready and the datapath ready.
ruleset ret: tcount_t; keep: boolean; sh_ready: boolean; ds_ready: boolean do
  rule "clock"
    (in_valid | c_valid | r_valid | s_valid | w_valid | tags_in_flight() > 0
     | m_valid | f_valid | relq_count > 0 | early_count > 0 | out_count > 0
     | req_count > 0)
    & (ret = TAGS | held[ret])
    & (ret < TAGS | !keep)
    & (ret = TAGS | packets[held_req[ret].pkt].late | keep)
    & (req_count > 0 | sh_ready)
    & (out_count > 0 | ds_ready)
  ==>
  var
    p_fire: boolean;
    p_tag: tag_t;
    p_from_chain: boolean;
    p_visit: rec_t;
    p_release_tile: boolean;
    p_rec: rec_t;
    p_item: ds_rec;
    x_succ_valid: boolean;
    x_succ: tag_t;
    x_chain: boolean;
    y_ready: boolean;
    y_visit: rec_t;
    queue_pop: boolean;
    s_stall: boolean;
    s_fire: boolean;
    s_last: boolean;
    s_quad: quad_t;
    s_has_tail: boolean;
    s_tail: tag_t;
    s_tail_use: payload_rec;
    s_tag: tag_t;
    s_from_fresh: boolean;
    s_from_release: boolean;
    r_conflict: boolean;
    r_to_s: boolean;
    r_move: boolean;
    r_rec_found: boolean;
    r_new_rec: boolean;
    r_rec: rec_t;
    r_release_tile: boolean;
    r_count: qcount_t;
    c_move: boolean;
    c_vec: vector_t;
    take_in: boolean;
    merge_early: boolean;
    merge_release: boolean;
    merged: ds_rec;
    out_pop: boolean;
    req_pop: boolean;
    link: boolean;
    matches: 0..TAGS;
    found: boolean;
    rl_next: seq_t;
    rl_before: seq_t;
    w_tail_valid: boolean;
  begin
    rl_before := rl;
    w_tail_valid := w_valid & w_has_tail & entries[w_tail].valid;
    if w_tail_valid then
      if payload[w_tail].pkt != w_tail_use.pkt | payload[w_tail].quad != w_tail_use.quad then
        error "W names a tag that was freed and used again since the lookup";
      endif;
    endif;

    -- Datapath takes the output head
    out_pop := ds_ready & out_count > 0;
    if out_pop then
      land(outq[0]);
    endif;

    -- Shader takes the request head
    req_pop := sh_ready & req_count > 0;
    if req_pop then
      if held[reqq[0].tag] then
        error "shader request with a tag the shader holds";
      endif;
    endif;

    -- Stage P: chain register first, then the ready-queue head
    p_fire := false;
    undefine p_tag;
    undefine p_visit;
    p_from_chain := false;
    if relq_count + (m_valid ? 1 : 0) + (f_valid ? 1 : 0) < RELEASE_DEPTH then
      if chain_valid then
        p_fire := true;
        p_tag := chain.tag;
        p_visit := chain.visit;
        p_from_chain := true;
      elsif head_valid then
        p_fire := true;
        p_tag := head.tag;
        p_visit := head.visit;
      endif;
    endif;
    p_release_tile := false;
    undefine p_rec;
    x_succ_valid := false;
    undefine x_succ;
    x_chain := false;
    undefine p_item;
    if p_fire then
      if !entries[p_tag].valid | !entries[p_tag].returned | entries[p_tag].waiting then
        error "release of an entry that is not valid, returned and ready";
      endif;
      if p_visit != entries[p_tag].visit then
        error "visit beside the released tag differs from its entry";
      endif;
      p_rec := p_visit;
      if !records[p_rec].busy | records[p_rec].count = 0 then
        error "release counted in a free visit record";
      endif;
      p_release_tile := records[p_rec].count = 1 & records[p_rec].last_seen;
      x_succ_valid := entries[p_tag].has_succ;
      if x_succ_valid then
        x_succ := entries[p_tag].succ;
        x_chain := entries[x_succ].returned | (RETURN_RELEASE_CHECK & ret = x_succ);
      endif;

      -- Both RAM reads are issued here
      p_item.is_quad := true;
      p_item.pkt := payload[p_tag].pkt;
      p_item.quad := payload[p_tag].quad;
      p_item.ret_pkt := retbuf[p_tag].pkt;
      p_item.ret_quad := retbuf[p_tag].quad;
      p_item.keep := retbuf[p_tag].keep;
      p_item.release_tile := p_release_tile;
    endif;
    -- Ready-queue head refill
    queue_pop := ready_count > 0 & (!head_valid | (p_fire & !p_from_chain));

    if p_fire then
      rl_next := seq_next(rl);
    else
      rl_next := rl;
    endif;

    -- Stage S: lowest quad left, tail lookup, tag allocation
    s_fire := false;
    s_last := false;
    undefine s_quad;
    s_has_tail := false;
    undefine s_tail;
    undefine s_tail_use;
    undefine s_tag;
    s_from_fresh := false;
    s_from_release := false;
    if s_valid then
      s_stall := (fresh = TAGS & freed_count = 0 & !(!FREED_TAG_WAIT & p_fire))
                 | req_count + (w_valid ? 1 : 0) >= REQ_DEPTH;
      if !s_stall then
        s_fire := true;
        found := false;
        for q: quad_t do
          if !found & s_left[q] then
            s_quad := q;
            found := true;
          endif;
        endfor;
        s_last := true;
        for q: quad_t do
          if q != s_quad & s_left[q] then
            s_last := false;
          endif;
        endfor;

        matches := 0;
        for t: tag_t do
          if s_vec[t] & entries[t].tail & entries[t].quad = s_quad then
            matches := matches + 1;
            s_has_tail := true;
            s_tail := t;
            s_tail_use := payload[t];
          endif;
        endfor;
        if matches > 1 then
          error "two tails on one position";
        endif;
        if W_BYPASS & w_valid & key_of(w_pkt) = key_of(s_pkt) & w_quad = s_quad then
          s_has_tail := true;
          s_tail := w_tag;
          s_tail_use.pkt := w_pkt;
          s_tail_use.quad := w_quad;
        endif;

        if fresh < TAGS then
          s_tag := fresh;
          s_from_fresh := true;
        elsif freed_count > 0 then
          s_tag := freed[0];
        else
          s_tag := p_tag;
          s_from_release := true;
        endif;
        if (entries[s_tag].valid & !s_from_release) | (w_valid & w_tag = s_tag) then
          error "allocated a tag that is in use";
        endif;
      endif;
    endif;

    -- Stage R: conflict, route and visit record
    r_move := false;
    r_to_s := false;
    r_new_rec := false;
    r_rec_found := false;
    undefine r_rec;
    if r_valid then
      r_conflict := exists t: tag_t do r_vec[t] endexists;
      if W_BYPASS & w_valid & key_of(w_pkt) = key_of(r_pkt) then
        r_conflict := true;
      endif;
      if S_BYPASS & s_valid & key_of(s_pkt) = key_of(r_pkt) then
        r_conflict := true;
      endif;
      r_to_s := covered(r_pkt) & (packets[r_pkt].late | r_conflict);
      if open_valid then
        r_rec := open_rec;
        r_rec_found := true;
      elsif r_to_s then
        for r: rec_t do
          if !r_rec_found & !records[r].busy then
            r_rec := r;
            r_rec_found := true;
            r_new_rec := true;
          endif;
        endfor;
      endif;
      if r_to_s then
        r_move := (!s_valid | (s_fire & s_last)) & r_rec_found;
      else
        r_move := early_count < EARLY_DEPTH;
      endif;
    endif;

    -- Stage C compares against the table as it stands
    c_move := c_valid & (!r_valid | r_move);
    undefine c_vec;
    if c_move then
      for t: tag_t do
        c_vec[t] := entries[t].valid & entries[t].key = key_of(c_pkt);
      endfor;
    endif;
    take_in := in_valid & (!c_valid | c_move);

    -- Merge: the early head leaves once RO reaches its rl
    merge_early := false;
    merge_release := false;
    undefine merged;
    if out_count < OUT_DEPTH then
      if early_count > 0 & ro = earlyq[0].rl then
        merge_early := true;
        merged.is_quad := false;
        merged.pkt := earlyq[0].pkt;
        merged.release_tile := earlyq[0].release_tile;
      elsif relq_count > 0 then
        merge_release := true;
        merged := relq[0];
      endif;
    endif;

    -- An early packet behind a late one waits only for S to take the late one
    if !EARLY_WAITS_FOR_TAG & c_valid & !c_move & !packets[c_pkt].late & !depends(c_pkt)
       & r_to_s & ((s_valid & fresh = TAGS & freed_count = 0) | !r_rec_found) then
      error "early packet held by a shader return it does not depend on";
    endif;

    -- With both readies high and no quad at the shader something must move
    if ds_ready & sh_ready & !(exists t: tag_t do held[t] endexists)
       & !(out_pop | req_pop | p_fire | queue_pop | s_fire | r_move | c_move | take_in
           | merge_early | merge_release | m_valid | f_valid | w_valid) then
      error "no progress with the shader idle and the datapath ready";
    endif;

    -- Conditions the run must reach
    cover "no free tag holds S" s_valid & fresh = TAGS & freed_count = 0;
    cover "shader request queue holds S"
      s_valid & !(fresh = TAGS & freed_count = 0) & req_count + (w_valid ? 1 : 0) >= REQ_DEPTH;
    cover "full visit record table holds R" r_valid & r_to_s & !r_rec_found;
    cover "full early queue holds R" r_valid & !r_to_s & early_count = EARLY_DEPTH;
    cover "release credit holds P"
      !p_fire & (chain_valid | head_valid);
    cover "full output queue holds the merge"
      out_count = OUT_DEPTH & (early_count > 0 | relq_count > 0);
    cover "early head waits for a released quad"
      early_count > 0 & ro != earlyq[0].rl & out_count < OUT_DEPTH;
    cover "return buffer full"
      forall t: tag_t do entries[t].valid & entries[t].returned endforall;
    cover "freed tag allocated again" s_fire & !s_from_fresh;
    cover "conflict seen only in W"
      r_valid & !(exists t: tag_t do r_vec[t] endexists) & w_valid
      & key_of(w_pkt) = key_of(r_pkt) & !(s_valid & key_of(s_pkt) = key_of(r_pkt));
    cover "conflict seen only in S"
      r_valid & !(exists t: tag_t do r_vec[t] endexists)
      & !(w_valid & key_of(w_pkt) = key_of(r_pkt)) & s_valid & key_of(s_pkt) = key_of(r_pkt);
    cover "tail taken from W" s_fire & w_valid & s_has_tail & s_tail = w_tag;
    cover "tail released in the cycle of its link" w_tail_valid & p_fire & p_tag = w_tail;
    cover "tail released before its link" w_valid & w_has_tail & !entries[w_tail].valid;
    cover "return in the cycle its predecessor is released"
      ret < TAGS & p_fire & x_succ_valid & x_succ = ret;
    cover "chain register releases" p_fire & p_from_chain;
    cover "chain register ahead of the ready-queue head" p_fire & p_from_chain & head_valid;
    cover "head refilled in the cycle of its release"
      p_fire & !p_from_chain & queue_pop;
    cover "ready queue held behind a full head" ready_count > 0 & !queue_pop;
    cover "last packet in R while P releases its visit"
      r_move & !r_to_s & packets[r_pkt].last & open_valid & p_fire & p_rec = r_rec;
    cover "discarded quad released" p_fire & !retbuf[p_tag].keep;
    cover "release counter wraps" p_fire & rl = COUNT_MOD - 1;

    -- UPDATE: OUTPUT QUEUE
    if out_pop then
      for i: 0..OUT_DEPTH-1 do
        if i + 1 < out_count then
          outq[i] := outq[i + 1];
        endif;
      endfor;
      out_count := out_count - 1;
      undefine outq[out_count];
    endif;
    if merge_early | merge_release then
      outq[out_count] := merged;
      out_count := out_count + 1;
    endif;

    -- UPDATE: SHADER
    if req_pop then
      held[reqq[0].tag] := true;
      held_req[reqq[0].tag].pkt := reqq[0].pkt;
      held_req[reqq[0].tag].quad := reqq[0].quad;
      for i: 0..REQ_DEPTH-1 do
        if i + 1 < req_count then
          reqq[i] := reqq[i + 1];
        endif;
      endfor;
      req_count := req_count - 1;
      undefine reqq[req_count];
    endif;

    y_ready := false;
    undefine y_visit;
    if ret < TAGS then
      if !entries[ret].valid | entries[ret].returned then
        error "return hits a tag that is not waiting for it";
      endif;
      retbuf[ret].pkt := held_req[ret].pkt;
      retbuf[ret].quad := held_req[ret].quad;
      retbuf[ret].keep := keep;
      packets[held_req[ret].pkt].keep[held_req[ret].quad] := keep;
      held[ret] := false;
      undefine held_req[ret];
      y_ready := !entries[ret].waiting;
      y_visit := entries[ret].visit;
      entries[ret].returned := true;
    endif;

    -- UPDATE: STAGE P
    if p_fire then
      if p_from_chain then
        chain_valid := false;
        undefine chain;
      else
        head_valid := false;
        undefine head;
      endif;

      -- Successor returned before or in this cycle goes to the chain
      if x_succ_valid then
        if x_chain then
          chain_valid := true;
          chain.tag := x_succ;
          chain.visit := entries[x_succ].visit;
        endif;
        entries[x_succ].waiting := false;
      endif;

      undefine entries[p_tag];
      entries[p_tag].valid := false;
      undefine payload[p_tag];
      undefine retbuf[p_tag];
      if !s_from_release then
        freed[freed_count] := p_tag;
        freed_count := freed_count + 1;
      endif;

      records[p_rec].count := records[p_rec].count - 1;
      if p_release_tile then
        undefine records[p_rec];
        records[p_rec].busy := false;
      endif;
    endif;
    if queue_pop then
      head_valid := true;
      head := readyq[0];
      for i: tag_t do
        if i + 1 < ready_count then
          readyq[i] := readyq[i + 1];
        endif;
      endfor;
      ready_count := ready_count - 1;
      undefine readyq[ready_count];
    endif;
    if y_ready then
      readyq[ready_count].tag := ret;
      readyq[ready_count].visit := y_visit;
      ready_count := ready_count + 1;
    endif;
    rl := rl_next;

    -- UPDATE: RELEASE DATAPATH (M, F and the release queue)
    if merge_release then
      for i: 0..RELEASE_DEPTH-1 do
        if i + 1 < relq_count then
          relq[i] := relq[i + 1];
        endif;
      endfor;
      relq_count := relq_count - 1;
      undefine relq[relq_count];
      ro := seq_next(ro);
    endif;
    if f_valid then
      if relq_count = RELEASE_DEPTH then
        error "release queue overflow";
      endif;
      relq[relq_count] := f_item;
      relq_count := relq_count + 1;
    endif;
    f_valid := m_valid;
    f_item := m_item;
    m_valid := p_fire;
    m_item := p_item;

    -- UPDATE: STAGE W
    if w_valid then
      link := false;
      if w_tail_valid then
        link := !(LINK_RELEASE_CHECK & p_fire & p_tag = w_tail);
        if link then
          entries[w_tail].has_succ := true;
          entries[w_tail].succ := w_tag;
        endif;
      endif;
      entries[w_tag].valid := true;
      entries[w_tag].key := key_of(w_pkt);
      entries[w_tag].quad := w_quad;
      entries[w_tag].tail := true;
      entries[w_tag].returned := false;
      entries[w_tag].waiting := link;
      entries[w_tag].has_succ := false;
      entries[w_tag].visit := w_visit;
      payload[w_tag].pkt := w_pkt;
      payload[w_tag].quad := w_quad;
      if w_has_tail then
        entries[w_tail].tail := false;
      endif;

      if req_count = REQ_DEPTH then
        error "shader request queue overflow";
      endif;
      reqq[req_count].tag := w_tag;
      reqq[req_count].pkt := w_pkt;
      reqq[req_count].quad := w_quad;
      req_count := req_count + 1;
    endif;

    -- Held vectors lose the release and gain the W entry
    for t: tag_t do
      if p_fire & p_tag = t then
        if r_valid then r_vec[t] := false; endif;
        if s_valid then s_vec[t] := false; endif;
        if c_move then c_vec[t] := false; endif;
      endif;
      if w_valid & w_tag = t then
        if r_valid & key_of(w_pkt) = key_of(r_pkt) then r_vec[t] := true; endif;
        if s_valid & key_of(w_pkt) = key_of(s_pkt) then s_vec[t] := true; endif;
        if c_move & key_of(w_pkt) = key_of(c_pkt) then c_vec[t] := true; endif;
      endif;
    endfor;

    -- UPDATE: STAGE S TO W
    if s_fire then
      w_valid := true;
      w_tag := s_tag;
      w_pkt := s_pkt;
      w_quad := s_quad;
      w_has_tail := s_has_tail;
      if s_has_tail then
        w_tail := s_tail;
        w_tail_use := s_tail_use;
      else
        undefine w_tail;
        undefine w_tail_use;
      endif;
      w_visit := s_rec;
      if s_from_fresh then
        fresh := fresh + 1;
      elsif !s_from_release then
        for i: tag_t do
          if i + 1 < freed_count then
            freed[i] := freed[i + 1];
          endif;
        endfor;
        freed_count := freed_count - 1;
        undefine freed[freed_count];
      endif;
      s_left[s_quad] := false;
      if s_last then
        s_valid := false;
        undefine s_pkt;
        undefine s_vec;
        undefine s_left;
        undefine s_rec;
      endif;
    else
      w_valid := false;
      undefine w_tag;
      undefine w_pkt;
      undefine w_quad;
      undefine w_has_tail;
      undefine w_tail;
      undefine w_tail_use;
      undefine w_visit;
    endif;

    -- UPDATE: STAGE R (route, visit record, early queue)
    if merge_early then
      for i: 0..EARLY_DEPTH-1 do
        if i + 1 < early_count then
          earlyq[i] := earlyq[i + 1];
        endif;
      endfor;
      early_count := early_count - 1;
      undefine earlyq[early_count];
    endif;
    if r_move then
      packets[r_pkt].split := r_to_s;
      if r_to_s then
        if r_new_rec then
          records[r_rec].busy := true;
          records[r_rec].count := 0;
          records[r_rec].last_seen := false;
        endif;
        records[r_rec].count := records[r_rec].count + cover_count(r_pkt);
        if packets[r_pkt].last then
          records[r_rec].last_seen := true;
          open_valid := false;
          undefine open_rec;
        else
          open_valid := true;
          open_rec := r_rec;
        endif;
        s_valid := true;
        s_pkt := r_pkt;
        s_vec := r_vec;
        s_left := packets[r_pkt].coverage;
        s_rec := r_rec;
      else
        r_release_tile := false;
        if packets[r_pkt].last then
          if !open_valid then
            r_release_tile := true;
          else
            if VISIT_RELEASE_IN_R then
              r_count := records[r_rec].count;  -- P's release already taken off
            else
              r_count := records[r_rec].count + ((p_fire & p_rec = r_rec) ? 1 : 0);
            endif;
            if r_count = 0 then
              r_release_tile := true;
              undefine records[r_rec];
              records[r_rec].busy := false;
            else
              records[r_rec].last_seen := true;
            endif;
            open_valid := false;
            undefine open_rec;
          endif;
        endif;
        earlyq[early_count].pkt := r_pkt;
        if MERGE_RL_WITH_P then
          earlyq[early_count].rl := rl_next;
        else
          earlyq[early_count].rl := rl_before;
        endif;
        earlyq[early_count].release_tile := r_release_tile;
        early_count := early_count + 1;
      endif;
      r_valid := false;
      undefine r_pkt;
      undefine r_vec;
    endif;

    -- UPDATE: STAGE C TO R, INPUT TO C
    if c_move then
      r_valid := true;
      r_pkt := c_pkt;
      r_vec := c_vec;
      c_valid := false;
      undefine c_pkt;
    endif;
    if take_in then
      c_valid := true;
      c_pkt := next_pkt - 1;
      in_valid := false;
    endif;

    -- A free entry keeps no fields
    for t: tag_t do
      if !entries[t].valid then
        undefine entries[t];
        entries[t].valid := false;
      endif;
    endfor;
  end;
endruleset;

rule "idle"
  work_done()
==>
begin
end;

-- PROPERTIES

invariant "held vectors equal the valid entries with their key"
  (!r_valid | forall t: tag_t do
                r_vec[t] = (entries[t].valid & entries[t].key = key_of(r_pkt))
              endforall)
  & (!s_valid | forall t: tag_t do
                  s_vec[t] = (entries[t].valid & entries[t].key = key_of(s_pkt))
                endforall);

invariant "every tag is free, allocated or in use exactly once"
  freed_count + tags_in_flight() = fresh
  & (forall i: tag_t do
       i >= freed_count
       | (!entries[freed[i]].valid & !(w_valid & w_tag = freed[i])
          & forall j: tag_t do j >= freed_count | j = i | freed[j] != freed[i] endforall)
     endforall);

invariant "one tail per position"
  forall t: tag_t do
    forall u: tag_t do
      t = u | !entries[t].valid | !entries[u].valid | !entries[t].tail | !entries[u].tail
      | entries[t].key != entries[u].key | entries[t].quad != entries[u].quad
    endforall
  endforall;

invariant "RL minus RO counts the releases behind the merge"
  seq_distance(ro, rl) = relq_count + (m_valid ? 1 : 0) + (f_valid ? 1 : 0)
  & (forall i: 0..EARLY_DEPTH-1 do
       i >= early_count | seq_distance(ro, earlyq[i].rl) <= seq_distance(ro, rl)
     endforall);

invariant "a waiting entry has a valid predecessor linked to it"
  forall t: tag_t do
    !entries[t].valid | !entries[t].waiting
    | exists u: tag_t do
        entries[u].valid & entries[u].has_succ & entries[u].succ = t
      endexists
  endforall;

invariant "release candidates are returned, not waiting and carry their visit"
  (!chain_valid | ready_ok(chain))
  & (!head_valid | ready_ok(head))
  & (forall i: tag_t do i >= ready_count | ready_ok(readyq[i]) endforall);

invariant "a tag is a release candidate at most once"
  (!chain_valid | !head_valid | chain.tag != head.tag)
  & (forall i: tag_t do
       i >= ready_count
       | ((!chain_valid | readyq[i].tag != chain.tag) & (!head_valid | readyq[i].tag != head.tag)
          & forall j: tag_t do j >= ready_count | j = i | readyq[j].tag != readyq[i].tag endforall)
     endforall);

