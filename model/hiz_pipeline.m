const
  TILES: 2;
  DMAX: 2;
  CLEAR_VALUE: 2;
  CLAMP_LO: 1;
  CLAMP_HI: 2;

  -- PROTOCOL CHOICES
  -- The shipped values are the rules of the specification. Each other value
  -- reproduces one counterexample listed in the model notes.
  SNOOP_WRITES: true;          -- carried entries follow every write to their entry
  CLAMP_BEFORE_TEST: true;
  WIDE_TO_FULL: true;
  STENCIL_NO_REJECT: true;

type
  depth_t: 0..DMAX;
  index_t: 0..TILES-1;
  count_t: 0..TILES;
  func_t: enum {NEVER, LESS, EQUAL, LEQUAL, GREATER, NOTEQUAL, GEQUAL, ALWAYS};
  mode_t: enum {PLAIN, CLAMPED, WIDE, STENCIL};
  answer_t: enum {REJECT, ACCEPT, FINE};
  block_t: enum {CLEARED, STORED};
  status_t: enum {T_WAIT, T_OFFERED, T_PIPE, T_RESERVED, T_DONE};
  slot_t: enum {ABSENT, RESIDENT, EVICTING};

  entry_t: record
    lo: depth_t;
    hi: depth_t;
    state: block_t;
  end;

  tile_rec: record
    func: func_t;
    rmin: depth_t;
    rmax: depth_t;
    mode: mode_t;              -- clamp on, exported or unusable depth, or stencil fail op
    answer: answer_t;
    status: status_t;
  end;

  stage_rec: record
    valid: boolean;
    index: index_t;
    carried: entry_t;          -- entry read at lookup
  end;

var
  tiles: array [index_t] of tile_rec;
  next_tile: count_t;
  entry: entry_t;
  s0: stage_rec;               -- lookup read
  s1: stage_rec;               -- test
  s2: stage_rec;               -- reservation
  s3: stage_rec;               -- widen commit
  update: record
    valid: boolean;
    value: depth_t;
    state: block_t;
  end;
  slot: slot_t;
  dirty: boolean;
  ref_depth: depth_t;
  mem_depth: depth_t;
  mem_state: block_t;

-- COMPARE AND TABLES

function passes(f: func_t; z: depth_t; v: depth_t): boolean;
begin
  switch f
  case NEVER:    return false;
  case LESS:     return z < v;
  case EQUAL:    return z = v;
  case LEQUAL:   return z <= v;
  case GREATER:  return z > v;
  case NOTEQUAL: return z != v;
  case GEQUAL:   return z >= v;
  else           return true;
  endswitch;
end;

function clamp(z: depth_t): depth_t;
begin
  if z < CLAMP_LO then
    return CLAMP_LO;
  elsif z > CLAMP_HI then
    return CLAMP_HI;
  endif;
  return z;
end;

-- Range the HiZ test and widen use.
function test_lo(i: index_t): depth_t;
begin
  if tiles[i].mode = CLAMPED & CLAMP_BEFORE_TEST then
    return clamp(tiles[i].rmin);
  endif;
  return tiles[i].rmin;
end;

function test_hi(i: index_t): depth_t;
begin
  if tiles[i].mode = CLAMPED & CLAMP_BEFORE_TEST then
    return clamp(tiles[i].rmax);
  endif;
  return tiles[i].rmax;
end;

function widen_lo(i: index_t): depth_t;
begin
  if tiles[i].mode = WIDE & WIDE_TO_FULL then
    return 0;
  endif;
  return test_lo(i);
end;

function widen_hi(i: index_t): depth_t;
begin
  if tiles[i].mode = WIDE & WIDE_TO_FULL then
    return DMAX;
  endif;
  return test_hi(i);
end;

-- Values a sample of the tile can store.
function can_store(i: index_t; z: depth_t): boolean;
begin
  switch tiles[i].mode
  case WIDE:
    return true;
  case CLAMPED:
    return exists y: depth_t do
             tiles[i].rmin <= y & y <= tiles[i].rmax & clamp(y) = z
           endexists;
  else
    return tiles[i].rmin <= z & z <= tiles[i].rmax;
  endswitch;
end;

function table(f: func_t; a: depth_t; b: depth_t; lo: depth_t; hi: depth_t): answer_t;
begin
  switch f
  case LESS:
    if a >= hi then return REJECT; elsif b < lo then return ACCEPT; endif;
  case LEQUAL:
    if a > hi then return REJECT; elsif b <= lo then return ACCEPT; endif;
  case GREATER:
    if b <= lo then return REJECT; elsif a > hi then return ACCEPT; endif;
  case GEQUAL:
    if b < lo then return REJECT; elsif a >= hi then return ACCEPT; endif;
  case EQUAL:
    if b < lo | a > hi then return REJECT; endif;
  case NOTEQUAL:
    if b < lo | a > hi then return ACCEPT; endif;
  case ALWAYS:
    return ACCEPT;
  case NEVER:
    return REJECT;
  endswitch;
  return FINE;
end;

function widening(s: stage_rec): boolean;
begin
  return s.valid & tiles[s.index].answer != REJECT;
end;

function hiz_answer(i: index_t; lo: depth_t; hi: depth_t): answer_t;
var a: answer_t;
begin
  if tiles[i].mode = WIDE then
    return FINE;
  endif;
  a := table(tiles[i].func, test_lo(i), test_hi(i), lo, hi);
  if a = REJECT & tiles[i].mode = STENCIL & STENCIL_NO_REJECT then
    return FINE;
  endif;
  return a;
end;

-- PENDING WRITES

function pending(j: index_t): boolean;
begin
  return tiles[j].status = T_RESERVED
         | (tiles[j].status = T_PIPE
            & ((s2.valid & s2.index = j) | (s3.valid & s3.index = j))
            & tiles[j].answer != REJECT);
end;

function oldest_reserved(): index_t;
var i: index_t;
begin
  i := TILES - 1;
  for j: index_t do
    if tiles[TILES - 1 - j].status = T_RESERVED then
      i := TILES - 1 - j;
    endif;
  endfor;
  return i;
end;

-- Every value the sample of tile i can meet must give the answer.
function answer_sound(i: index_t; a: answer_t): boolean;
begin
  if a = FINE then
    return true;
  endif;
  return forall z: depth_t do
           !can_store(i, z)
           | ((passes(tiles[i].func, z, ref_depth) = (a = ACCEPT))
              & (forall j: index_t do
                   !(j < i & pending(j))
                   | (forall v: depth_t do
                        !can_store(j, v) | passes(tiles[i].func, z, v) = (a = ACCEPT)
                      endforall)
                 endforall))
         endforall;
end;

function bounds_lo(): depth_t;
var v: depth_t;
begin
  v := entry.lo;
  if widening(s2) & widen_lo(s2.index) < v then
    v := widen_lo(s2.index);
  endif;
  if widening(s3) & widen_lo(s3.index) < v then
    v := widen_lo(s3.index);
  endif;
  return v;
end;

function bounds_hi(): depth_t;
var v: depth_t;
begin
  v := entry.hi;
  if widening(s2) & widen_hi(s2.index) > v then
    v := widen_hi(s2.index);
  endif;
  if widening(s3) & widen_hi(s3.index) > v then
    v := widen_hi(s3.index);
  endif;
  return v;
end;

function work_done(): boolean;
begin
  return next_tile = TILES & !s0.valid & !s1.valid & !s2.valid & !s3.valid
         & (forall i: index_t do tiles[i].status = T_DONE endforall);
end;

procedure snoop(var s: stage_rec; w: entry_t);
begin
  if SNOOP_WRITES & s.valid then
    s.carried := w;
  endif;
end;

-- START

ruleset stored: depth_t; cleared: boolean do
  startstate "tile contents"
  var v: depth_t;
  begin
    v := stored;
    if cleared then
      v := CLEAR_VALUE;
    endif;
    undefine tiles;
    for i: index_t do
      tiles[i].status := T_WAIT;
    endfor;
    next_tile := 0;
    undefine s0;
    s0.valid := false;
    undefine s1;
    s1.valid := false;
    undefine s2;
    s2.valid := false;
    undefine s3;
    s3.valid := false;
    undefine update;
    update.valid := false;
    slot := ABSENT;
    dirty := false;
    ref_depth := v;
    entry.lo := v;
    entry.hi := v;
    mem_depth := v;
    if cleared then
      entry.state := CLEARED;
      mem_state := CLEARED;
    else
      entry.state := STORED;
      mem_state := STORED;
    endif;
  endstartstate;
endruleset;

-- RASTERIZER

ruleset f: func_t; a: depth_t; b: depth_t; m: mode_t do
  rule "offer tile"
    next_tile < TILES & a <= b & tiles[next_tile].status = T_WAIT
    & (next_tile = 0 | (m = PLAIN & a = b))
  ==>
  begin
    tiles[next_tile].func := f;
    tiles[next_tile].rmin := a;
    tiles[next_tile].rmax := b;
    tiles[next_tile].mode := m;
    tiles[next_tile].status := T_OFFERED;
  end;
endruleset;

-- PIPELINE CLOCK

rule "clock"
  s0.valid | s1.valid | s2.valid | s3.valid | update.valid
  | (next_tile < TILES & tiles[next_tile].status = T_OFFERED)
==>
var
  write: boolean;
  written: entry_t;
  advance2: boolean;
  advance1: boolean;
  advance0: boolean;
  n1: stage_rec;
  n2: stage_rec;
  n3: stage_rec;
  lo: depth_t;
  hi: depth_t;
  a: answer_t;
  i: index_t;
begin
  -- Write port: commit first, then eviction update
  write := false;
  if widening(s3) then
    write := true;
    written := s3.carried;
    if widen_lo(s3.index) < written.lo then
      written.lo := widen_lo(s3.index);
    endif;
    if widen_hi(s3.index) > written.hi then
      written.hi := widen_hi(s3.index);
    endif;
  elsif update.valid then
    write := true;
    written.lo := update.value;
    written.hi := update.value;
    written.state := update.state;
  endif;

  -- Reservation
  undefine n3;
  n3.valid := false;
  advance2 := false;
  if s2.valid then
    i := s2.index;
    if tiles[i].answer = REJECT then
      advance2 := true;
      tiles[i].status := T_DONE;
    elsif slot != EVICTING then
      advance2 := true;
      if slot = ABSENT then
        if s2.carried.state = CLEARED then
          if CLEAR_VALUE != ref_depth then
            error "fill from cleared state lost the stored tile";
          endif;
        elsif mem_depth != ref_depth then
          error "fill returned stale tile data";
        endif;
        slot := RESIDENT;
        dirty := false;
      endif;
      tiles[i].status := T_RESERVED;
      n3 := s2;
    endif;
  endif;

  -- Test with forwarding from reservation and commit
  undefine n2;
  n2.valid := false;
  if s2.valid & !advance2 then
    n2 := s2;
  endif;
  advance1 := s1.valid & (!s2.valid | advance2);
  if advance1 then
    i := s1.index;
    lo := s1.carried.lo;
    hi := s1.carried.hi;
    if widening(s2) then
      if widen_lo(s2.index) < lo then lo := widen_lo(s2.index); endif;
      if widen_hi(s2.index) > hi then hi := widen_hi(s2.index); endif;
    endif;
    if widening(s3) then
      if widen_lo(s3.index) < lo then lo := widen_lo(s3.index); endif;
      if widen_hi(s3.index) > hi then hi := widen_hi(s3.index); endif;
    endif;
    a := hiz_answer(i, lo, hi);
    if a = REJECT & tiles[i].mode = STENCIL then
      error "rejected a tile whose failing samples change stencil";
    endif;
    if !answer_sound(i, a) then
      if a = REJECT then
        error "rejected a tile with a sample that can pass";
      else
        error "accepted a tile with a sample that can fail";
      endif;
    endif;
    tiles[i].answer := a;
    n2 := s1;
  endif;

  -- Lookup read returns the array contents from before this cycle's write
  undefine n1;
  n1.valid := false;
  if !advance1 & s1.valid then
    n1 := s1;
  endif;
  advance0 := s0.valid & (!s1.valid | advance1);
  if advance0 then
    n1 := s0;
    n1.carried := entry;
  endif;

  -- Array write and snooping of carried copies
  if write then
    entry := written;
    if update.valid & !widening(s3) then
      slot := ABSENT;
      undefine update;
      update.valid := false;
    endif;
    snoop(n1, written);
    snoop(n2, written);
    snoop(n3, written);
  endif;

  s3 := n3;
  s2 := n2;
  s1 := n1;
  if advance0 then
    undefine s0;
    s0.valid := false;
  endif;

  -- New tile enters lookup
  if !s0.valid & next_tile < TILES & tiles[next_tile].status = T_OFFERED then
    s0.valid := true;
    s0.index := next_tile;
    undefine s0.carried;
    tiles[next_tile].status := T_PIPE;
    next_tile := next_tile + 1;
  endif;
end;

-- TILE CACHE AND DATAPATH

ruleset z: depth_t do
  rule "packet"
    (exists i: index_t do tiles[i].status = T_RESERVED endexists)
    & can_store(oldest_reserved(), z)
  ==>
  var i: index_t; pass: boolean;
  begin
    i := oldest_reserved();
    pass := passes(tiles[i].func, z, ref_depth);
    if tiles[i].answer = ACCEPT & !pass then
      error "accepted sample fails";
    endif;
    if pass then
      ref_depth := z;
      dirty := true;
    endif;
    tiles[i].status := T_DONE;
  end;
endruleset;

rule "evict"
  slot = RESIDENT & !update.valid
  & (forall i: index_t do tiles[i].status != T_RESERVED endforall)
==>
begin
  if dirty then
    mem_depth := ref_depth;
    mem_state := STORED;
  endif;
  update.valid := true;
  update.value := ref_depth;
  update.state := mem_state;
  slot := EVICTING;
  dirty := false;
end;

rule "idle"
  work_done()
==>
begin
end;

-- PROPERTIES

invariant "bounds bracket contents and pending writes"
  bounds_lo() <= ref_depth & ref_depth <= bounds_hi()
  & (forall j: index_t do
       !pending(j)
       | (forall v: depth_t do
            !can_store(j, v) | (bounds_lo() <= v & v <= bounds_hi())
          endforall)
     endforall);

invariant "entry state matches memory"
  slot != ABSENT | update.valid | entry.state = mem_state;

liveness "every tile is answered and its packet lands"
  work_done();
