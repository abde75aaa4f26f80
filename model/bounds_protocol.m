const
  TILES: 2;
  PRIMS: 3;
  DMAX: 2;
  NONE: PRIMS;                 -- no predecessor link
  SURFACE_CLEAR: 2;
  STORED_VALUE: 1;             -- tile 0 at start
  CLEAR_TO: 0;                 -- depth value of the CLEAR command
  WIDE_RANGE: 0;               -- range sent with an unusable or exported tile

  -- PROTOCOL CHOICES
  -- The shipped values are the rules of the specification. Each other value
  -- reproduces one counterexample listed in the model notes.
  HOLD_EVICTED_TAG: true;      -- tag visible until the eviction update lands
  AXI_READ_GUARD: true;        -- read waits for an outstanding write response
  FILL_ERROR_VALUE: 3;         -- 0 clear, 1 clear and widen, 2 clamp now, 3 clamp at reservation
  FILL_ERROR_DIRTY: true;
  META_ERROR_DIRTY: true;
  WIDE_TO_FULL: true;          -- unusable or exported range widens to the full range

type
  tile_t: 0..TILES-1;
  prim_t: 0..PRIMS-1;
  link_t: 0..PRIMS;
  count_t: 0..PRIMS;
  depth_t: 0..DMAX;
  bit_t: 0..1;
  func_t: enum {LESS, GREATER};
  answer_t: enum {REJECT, ACCEPT, FINE};
  block_t: enum {CLEARED, STORED};
  hiz_t: enum {H_IDLE, H_TESTED, H_RESERVED, H_DONE};
  packet_t: enum {K_NONE, K_READY, K_SHADER, K_RETURNED, K_QUEUED, K_DONE};
  slot_state_t: enum {S_INVALID, S_FILLING, S_VALID, S_EVICTING};
  line_state_t: enum {M_INVALID, M_FILLING, M_VALID};
  command_t: enum {C_NONE, C_CLEAR, C_FLUSH_WB, C_FLUSH_WAIT};
  planes_t: enum {P_DEPTH, P_STENCIL};

  entry_t: record
    lo: depth_t;
    hi: depth_t;
    state: block_t;
    stencil_cleared: boolean;
  end;
  line_t: array [tile_t] of entry_t;

  prim_rec: record
    tile: tile_t;
    depth: depth_t;            -- value written when the sample passes
    wide: boolean;             -- unusable range or exported depth
    discard: boolean;
    hiz: hiz_t;
    answer: answer_t;
    packet: packet_t;
    linked: boolean;           -- scoreboard entry held
    pred: link_t;
  end;

  slot_rec: record
    state: slot_state_t;
    tag: tile_t;
    depth: depth_t;
    stencil: bit_t;
    depth_dirty: boolean;
    stencil_dirty: boolean;
    depth_state: block_t;      -- state of the copy in memory
    stencil_cleared: boolean;
    lo: depth_t;               -- bounds at reservation, kept while filling
    hi: depth_t;
  end;

  fill_rec: record
    waiting: boolean;
    depth: boolean;
    stencil: boolean;
  end;

  update_rec: record
    valid: boolean;
    tile: tile_t;
    depth_fields: boolean;
    stencil_fields: boolean;
    value: depth_t;
    state: block_t;
    stencil_cleared: boolean;
  end;

  -- One write burst per tile carries whichever planes are dirty.
  tile_write_rec: record
    busy: boolean;
    has_depth: boolean;
    has_stencil: boolean;
    depth: depth_t;
    stencil: bit_t;
  end;

  line_write_rec: record
    busy: boolean;
    data: line_t;
  end;

var
  -- FRONT END
  next_prim: count_t;
  command: command_t;
  clear_planes: planes_t;
  clear_depth: depth_t;
  commands_left: 0..1;
  errors_left: 0..1;
  line_evictions_left: 0..1;

  -- PIPELINE AND SCOREBOARD
  prims: array [prim_t] of prim_rec;
  queue: array [prim_t] of prim_t;
  queue_count: count_t;

  -- CACHES
  slot: slot_rec;
  fill: fill_rec;
  update: update_rec;
  line: record
    state: line_state_t;
    dirty: boolean;
    entry: line_t;
  end;
  line_read: boolean;

  -- AXI AND MEMORY
  tile_write: array [tile_t] of tile_write_rec;
  line_write: line_write_rec;
  mem_depth: array [tile_t] of depth_t;
  mem_stencil: array [tile_t] of bit_t;
  mem_line: line_t;

  -- REFERENCE
  ref_depth: array [tile_t] of depth_t;
  ref_stencil: array [tile_t] of bit_t;

-- DRAW STATE

function func_of(p: prim_t): func_t;
begin
  if p = 0 then
    return LESS;
  endif;
  return GREATER;
end;

function late_of(p: prim_t): boolean;
begin
  return p = 0;
end;

function stencil_of(p: prim_t): boolean;
begin
  return p = 0;
end;

function passes(f: func_t; v: depth_t; stored: depth_t): boolean;
begin
  if f = LESS then
    return v < stored;
  endif;
  return v > stored;
end;

function min2(a: depth_t; b: depth_t): depth_t;
begin
  if a < b then
    return a;
  endif;
  return b;
end;

function max2(a: depth_t; b: depth_t): depth_t;
begin
  if a > b then
    return a;
  endif;
  return b;
end;

-- PRIMITIVE STATUS

function issued(p: prim_t): boolean;
begin
  return p < next_prim;
end;

function widening(p: prim_t): boolean;
begin
  return issued(p) & (prims[p].hiz = H_TESTED | prims[p].hiz = H_RESERVED);
end;

function writing(p: prim_t): boolean;
begin
  return issued(p) & prims[p].hiz != H_IDLE & prims[p].answer != REJECT
         & prims[p].packet != K_DONE;
end;

function pinning(p: prim_t): boolean;
begin
  return writing(p) & prims[p].hiz != H_TESTED;
end;

function pinned(t: tile_t): boolean;
begin
  return exists p: prim_t do pinning(p) & prims[p].tile = t endexists;
end;

function retired(p: prim_t): boolean;
begin
  return prims[p].hiz = H_DONE & (prims[p].answer = REJECT | prims[p].packet = K_DONE);
end;

function all_retired(): boolean;
begin
  return forall p: prim_t do !issued(p) | retired(p) endforall;
end;

function work_done(): boolean;
begin
  return next_prim = PRIMS & command = C_NONE & all_retired();
end;

function widen_lo(p: prim_t): depth_t;
begin
  if prims[p].wide then
    if WIDE_TO_FULL then
      return 0;
    endif;
    return WIDE_RANGE;
  endif;
  return prims[p].depth;
end;

function widen_hi(p: prim_t): depth_t;
begin
  if prims[p].wide then
    if WIDE_TO_FULL then
      return DMAX;
    endif;
    return WIDE_RANGE;
  endif;
  return prims[p].depth;
end;

-- MEMORY VIEW

function latest_depth(t: tile_t): depth_t;
begin
  if tile_write[t].busy & tile_write[t].has_depth then
    return tile_write[t].depth;
  endif;
  return mem_depth[t];
end;

function latest_stencil(t: tile_t): bit_t;
begin
  if tile_write[t].busy & tile_write[t].has_stencil then
    return tile_write[t].stencil;
  endif;
  return mem_stencil[t];
end;

-- Entry as a lookup would find it after any fill in flight.
function entry_lo(t: tile_t): depth_t;
begin
  if line.state = M_VALID then
    return line.entry[t].lo;
  elsif line_write.busy then
    return line_write.data[t].lo;
  endif;
  return mem_line[t].lo;
end;

function entry_hi(t: tile_t): depth_t;
begin
  if line.state = M_VALID then
    return line.entry[t].hi;
  elsif line_write.busy then
    return line_write.data[t].hi;
  endif;
  return mem_line[t].hi;
end;

function entry_state(t: tile_t): block_t;
begin
  if line.state = M_VALID then
    return line.entry[t].state;
  elsif line_write.busy then
    return line_write.data[t].state;
  endif;
  return mem_line[t].state;
end;

function entry_stencil_cleared(t: tile_t): boolean;
begin
  if line.state = M_VALID then
    return line.entry[t].stencil_cleared;
  elsif line_write.busy then
    return line_write.data[t].stencil_cleared;
  endif;
  return mem_line[t].stencil_cleared;
end;

function line_is_latest(): boolean;
begin
  if !line_write.busy then
    return true;
  endif;
  return mem_line = line_write.data;
end;

function depth_held(t: tile_t): boolean;
begin
  return (slot.state != S_INVALID & slot.tag = t)
         | (update.valid & update.tile = t & update.depth_fields);
end;

function stencil_held(t: tile_t): boolean;
begin
  return (slot.state != S_INVALID & slot.tag = t)
         | (update.valid & update.tile = t & update.stencil_fields);
end;

-- BOUNDS WITH PENDING WIDENINGS

function bounds_lo(t: tile_t; before: link_t): depth_t;
var v: depth_t;
begin
  v := entry_lo(t);
  for p: prim_t do
    if p < before & widening(p) & prims[p].tile = t then
      v := min2(v, widen_lo(p));
    endif;
  endfor;
  return v;
end;

function bounds_hi(t: tile_t; before: link_t): depth_t;
var v: depth_t;
begin
  v := entry_hi(t);
  for p: prim_t do
    if p < before & widening(p) & prims[p].tile = t then
      v := max2(v, widen_hi(p));
    endif;
  endfor;
  return v;
end;

function hiz_answer(p: prim_t): answer_t;
var lo: depth_t; hi: depth_t; r: depth_t;
begin
  if prims[p].wide then
    return FINE;
  endif;
  lo := bounds_lo(prims[p].tile, p);
  hi := bounds_hi(prims[p].tile, p);
  r := prims[p].depth;
  if func_of(p) = LESS then
    if r >= hi then
      return REJECT;
    elsif r < lo then
      return ACCEPT;
    endif;
  else
    if r <= lo then
      return REJECT;
    elsif r > hi then
      return ACCEPT;
    endif;
  endif;
  return FINE;
end;

-- Value the sample of p meets in primitive order.
function met_value(p: prim_t): depth_t;
var v: depth_t;
begin
  v := ref_depth[prims[p].tile];
  for j: prim_t do
    if j < p & writing(j) & prims[j].tile = prims[p].tile then
      if !prims[j].discard & passes(func_of(j), prims[j].depth, v) then
        v := prims[j].depth;
      endif;
    endif;
  endfor;
  return v;
end;

function unsettled(p: prim_t): boolean;
begin
  return exists j: prim_t do j < p & writing(j) & prims[j].tile = prims[p].tile endexists;
end;

-- QUEUE AND WRITES

procedure enqueue(p: prim_t);
begin
  queue[queue_count] := p;
  queue_count := queue_count + 1;
  prims[p].packet := K_QUEUED;
end;

procedure dequeue();
begin
  for i: prim_t do
    if i + 1 < queue_count then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
end;

procedure free_slot();
begin
  undefine slot;
  slot.state := S_INVALID;
end;

function slot_writes_free(depth_plane: boolean; stencil_plane: boolean): boolean;
begin
  return !tile_write[slot.tag].busy
         | ((!depth_plane | !slot.depth_dirty) & (!stencil_plane | !slot.stencil_dirty));
end;

-- Writes the chosen planes if dirty and queues their exact fields.
procedure write_back(depth_plane: boolean; stencil_plane: boolean);
begin
  if !tile_write[slot.tag].busy then
    tile_write[slot.tag].has_depth := false;
    tile_write[slot.tag].has_stencil := false;
  endif;
  update.valid := true;
  update.tile := slot.tag;
  update.depth_fields := depth_plane;
  update.stencil_fields := stencil_plane;
  if depth_plane then
    update.value := slot.depth;
    update.state := slot.depth_state;
    if slot.depth_dirty then
      tile_write[slot.tag].busy := true;
      tile_write[slot.tag].has_depth := true;
      tile_write[slot.tag].depth := slot.depth;
      update.state := STORED;
    endif;
  endif;
  if stencil_plane then
    update.stencil_cleared := slot.stencil_cleared;
    if slot.stencil_dirty then
      tile_write[slot.tag].busy := true;
      tile_write[slot.tag].has_stencil := true;
      tile_write[slot.tag].stencil := slot.stencil;
      update.stencil_cleared := false;
    endif;
  endif;
end;

procedure evict(depth_plane: boolean; stencil_plane: boolean);
begin
  write_back(depth_plane, stencil_plane);
  if HOLD_EVICTED_TAG then
    slot.state := S_EVICTING;
  else
    free_slot();
  endif;
end;

function depth_clearing(): boolean;
begin
  return command = C_CLEAR & clear_planes = P_DEPTH;
end;

function stencil_clearing(): boolean;
begin
  return command = C_CLEAR & clear_planes = P_STENCIL;
end;

function line_demand(): boolean;
begin
  return (exists p: prim_t do issued(p) & prims[p].hiz = H_IDLE endexists)
         | update.valid
         | (command = C_CLEAR & slot.state = S_INVALID);
end;

-- START

startstate "tile 0 stored, tile 1 cleared"
  undefine prims;
  for p: prim_t do
    prims[p].hiz := H_IDLE;
    prims[p].packet := K_NONE;
    prims[p].linked := false;
  endfor;
  undefine queue;
  queue_count := 0;
  next_prim := 0;
  command := C_NONE;
  undefine clear_planes;
  clear_depth := SURFACE_CLEAR;
  commands_left := 1;
  errors_left := 1;
  line_evictions_left := 1;

  free_slot();
  undefine fill;
  fill.waiting := false;
  undefine update;
  update.valid := false;
  undefine line;
  line.state := M_INVALID;
  line.dirty := false;
  line_read := false;

  for t: tile_t do
    undefine tile_write[t];
    tile_write[t].busy := false;
  endfor;
  undefine line_write;
  line_write.busy := false;

  mem_depth[0] := STORED_VALUE;
  mem_stencil[0] := 1;
  mem_line[0].lo := STORED_VALUE;
  mem_line[0].hi := STORED_VALUE;
  mem_line[0].state := STORED;
  mem_line[0].stencil_cleared := false;
  mem_depth[1] := 0;
  mem_stencil[1] := 0;
  mem_line[1].lo := SURFACE_CLEAR;
  mem_line[1].hi := SURFACE_CLEAR;
  mem_line[1].state := CLEARED;
  mem_line[1].stencil_cleared := true;

  ref_depth[0] := STORED_VALUE;
  ref_stencil[0] := 1;
  ref_depth[1] := SURFACE_CLEAR;
  ref_stencil[1] := 0;
endstartstate;

-- RASTERIZER

ruleset t: tile_t; d: depth_t; w: boolean; x: boolean do
  rule "tile"
    command = C_NONE & next_prim < PRIMS
    & (next_prim = PRIMS - 1 | t = 0)
    & (!w | late_of(next_prim))
    & (!x | (late_of(next_prim) & !w))
  ==>
  begin
    prims[next_prim].tile := t;
    prims[next_prim].depth := d;
    prims[next_prim].wide := w;
    prims[next_prim].discard := x;
    next_prim := next_prim + 1;
  end;
endruleset;

-- HIZ TEST

ruleset p: prim_t do
  rule "hiz test"
    issued(p) & prims[p].hiz = H_IDLE & line.state = M_VALID
    & (forall j: prim_t do j >= p | prims[j].hiz != H_IDLE endforall)
  ==>
  var a: answer_t;
  begin
    a := hiz_answer(p);
    prims[p].answer := a;
    if a = REJECT then
      if passes(func_of(p), prims[p].depth, met_value(p)) then
        error "rejected a sample that passes";
      endif;
      prims[p].hiz := H_DONE;
    else
      prims[p].hiz := H_TESTED;
    endif;
  end;
endruleset;

-- TILE RESERVATION

ruleset p: prim_t do
  rule "reserve resident tile"
    issued(p) & prims[p].hiz = H_TESTED
    & (forall j: prim_t do j >= p | (prims[j].hiz != H_IDLE & prims[j].hiz != H_TESTED) endforall)
    & (slot.state = S_FILLING | slot.state = S_VALID) & slot.tag = prims[p].tile
  ==>
  begin
    prims[p].hiz := H_RESERVED;
    prims[p].packet := K_READY;
  end;

  rule "reserve free slot"
    issued(p) & prims[p].hiz = H_TESTED
    & (forall j: prim_t do j >= p | (prims[j].hiz != H_IDLE & prims[j].hiz != H_TESTED) endforall)
    & slot.state = S_INVALID & line.state = M_VALID
  ==>
  var t: tile_t;
  begin
    t := prims[p].tile;
    slot.tag := t;
    slot.depth_dirty := false;
    slot.stencil_dirty := false;
    slot.depth_state := line.entry[t].state;
    slot.stencil_cleared := line.entry[t].stencil_cleared;
    fill.depth := false;
    fill.stencil := false;

    -- Depth plane
    if line.entry[t].state = CLEARED then
      slot.depth := clear_depth;
    elsif prims[p].answer = ACCEPT & !late_of(p) & !stencil_of(p) then
      undefine slot.depth;
    else
      fill.depth := true;
      slot.lo := line.entry[t].lo;
      slot.hi := line.entry[t].hi;
    endif;

    -- Stencil plane
    if line.entry[t].stencil_cleared then
      slot.stencil := 0;
    else
      fill.stencil := true;
    endif;

    if fill.depth | fill.stencil then
      slot.state := S_FILLING;
      fill.waiting := true;
    else
      slot.state := S_VALID;
      undefine fill;
      fill.waiting := false;
    endif;
    prims[p].hiz := H_RESERVED;
    prims[p].packet := K_READY;
  end;
endruleset;

-- WIDEN COMMIT

ruleset p: prim_t do
  rule "widen commit"
    issued(p) & prims[p].hiz = H_RESERVED & line.state = M_VALID
    & (forall j: prim_t do j >= p | prims[j].hiz != H_RESERVED endforall)
  ==>
  var t: tile_t;
  begin
    t := prims[p].tile;
    line.entry[t].lo := min2(line.entry[t].lo, widen_lo(p));
    line.entry[t].hi := max2(line.entry[t].hi, widen_hi(p));
    line.dirty := true;
    prims[p].hiz := H_DONE;
  end;
endruleset;

-- SCOREBOARD

ruleset p: prim_t do
  rule "scoreboard check"
    issued(p) & prims[p].packet = K_READY
    & (forall j: prim_t do j >= p | prims[j].packet != K_READY endforall)
  ==>
  var occupied: boolean;
  begin
    occupied := exists j: prim_t do prims[j].linked & prims[j].tile = prims[p].tile endexists;
    if late_of(p) | occupied then
      prims[p].pred := NONE;
      for j: prim_t do
        if prims[j].linked & prims[j].tile = prims[p].tile then
          prims[p].pred := j;
        endif;
      endfor;
      prims[p].linked := true;
      prims[p].packet := K_SHADER;
    else
      enqueue(p);
    endif;
  end;

  rule "shader return"
    issued(p) & prims[p].packet = K_SHADER
  ==>
  begin
    prims[p].packet := K_RETURNED;
  end;

  rule "release"
    issued(p) & prims[p].packet = K_RETURNED
    & (prims[p].pred = NONE | !prims[prims[p].pred].linked)
  ==>
  begin
    prims[p].linked := false;
    undefine prims[p].pred;
    enqueue(p);
  end;
endruleset;

-- DATAPATH

rule "datapath"
  queue_count > 0 & slot.state = S_VALID & slot.tag = prims[queue[0]].tile
==>
var p: prim_t; t: tile_t; pass: boolean;
begin
  p := queue[0];
  t := prims[p].tile;
  if prims[p].packet != K_QUEUED then
    error "update applied twice";
  endif;
  for j: prim_t do
    if j < p & writing(j) & prims[j].tile = t then
      error "update out of primitive order";
    endif;
  endfor;

  if isundefined(slot.depth) then
    if prims[p].answer != ACCEPT then
      error "unfilled block compared";
    endif;
  elsif slot.depth != ref_depth[t] then
    error "tile data differs from reference";
  endif;
  if slot.stencil != ref_stencil[t] then
    error "stencil data differs from reference";
  endif;

  if prims[p].answer = ACCEPT then
    if !passes(func_of(p), prims[p].depth, ref_depth[t]) then
      error "accepted a sample that fails";
    endif;
    pass := true;
  else
    pass := passes(func_of(p), prims[p].depth, slot.depth);
  endif;

  if pass & !prims[p].discard then
    slot.depth := prims[p].depth;
    slot.depth_dirty := true;
    ref_depth[t] := prims[p].depth;
    if stencil_of(p) then
      slot.stencil := 1;
      slot.stencil_dirty := true;
      ref_stencil[t] := 1;
    endif;
  endif;
  prims[p].packet := K_DONE;
  dequeue();
end;

-- TILE CACHE

rule "evict"
  command = C_NONE & slot.state = S_VALID & !pinned(slot.tag) & !update.valid
  & slot_writes_free(true, true)
==>
begin
  evict(true, true);
end;

ruleset failed: boolean do
  rule "fill read data"
    fill.waiting & (!AXI_READ_GUARD | !tile_write[slot.tag].busy)
    & (!failed | (errors_left > 0 & fill.depth
                  & (FILL_ERROR_VALUE != 1 | line.state = M_VALID)))
  ==>
  var t: tile_t; v: depth_t;
  begin
    t := slot.tag;
    if fill.depth & !failed then
      if mem_depth[t] != latest_depth(t) then
        error "tile fill returned data older than the last write";
      endif;
      slot.depth := mem_depth[t];
    elsif fill.depth then
      switch FILL_ERROR_VALUE
      case 0:
        v := clear_depth;
      case 1:
        v := clear_depth;
        line.entry[t].lo := min2(line.entry[t].lo, v);
        line.entry[t].hi := max2(line.entry[t].hi, v);
        line.dirty := true;
      case 2:
        v := max2(min2(clear_depth, entry_hi(t)), entry_lo(t));
      else
        v := max2(min2(clear_depth, slot.hi), slot.lo);
      endswitch;
      slot.depth := v;
      slot.depth_dirty := FILL_ERROR_DIRTY;
      ref_depth[t] := v;
      errors_left := 0;
    endif;
    if fill.stencil then
      if mem_stencil[t] != latest_stencil(t) then
        error "stencil fill returned data older than the last write";
      endif;
      slot.stencil := mem_stencil[t];
    endif;
    undefine slot.lo;
    undefine slot.hi;
    slot.state := S_VALID;
    undefine fill;
    fill.waiting := false;
  end;
endruleset;

-- METADATA CACHE

rule "metadata update"
  update.valid & line.state = M_VALID
==>
var t: tile_t;
begin
  t := update.tile;
  if update.depth_fields then
    line.entry[t].lo := update.value;
    line.entry[t].hi := update.value;
    line.entry[t].state := update.state;
  endif;
  if update.stencil_fields then
    line.entry[t].stencil_cleared := update.stencil_cleared;
  endif;
  line.dirty := true;
  if slot.state = S_EVICTING & slot.tag = t then
    free_slot();
  endif;
  undefine update;
  update.valid := false;
end;

rule "metadata miss"
  line.state = M_INVALID & line_demand()
==>
begin
  line.state := M_FILLING;
  line_read := true;
end;

ruleset failed: boolean do
  rule "metadata read data"
    line_read & (!AXI_READ_GUARD | !line_write.busy) & (!failed | errors_left > 0)
  ==>
  begin
    if !failed then
      if !line_is_latest() then
        error "metadata fill returned data older than the last write";
      endif;
      line.entry := mem_line;
      line.dirty := false;
    else
      for t: tile_t do
        line.entry[t].lo := 0;
        line.entry[t].hi := DMAX;
        line.entry[t].state := CLEARED;
        line.entry[t].stencil_cleared := true;
        if !depth_held(t) then
          ref_depth[t] := clear_depth;
        endif;
        if !stencil_held(t) then
          ref_stencil[t] := 0;
        endif;
      endfor;
      line.dirty := META_ERROR_DIRTY;
      errors_left := 0;
    endif;
    line.state := M_VALID;
    line_read := false;
  end;
endruleset;

-- Other lines of the set may claim the way at any time.
rule "metadata line replaced"
  line.state = M_VALID & line_evictions_left > 0 & command = C_NONE
  & !(exists p: prim_t do widening(p) endexists)
  & (!line.dirty | !line_write.busy)
==>
begin
  if line.dirty then
    line_write.busy := true;
    line_write.data := line.entry;
  endif;
  undefine line;
  line.state := M_INVALID;
  line.dirty := false;
  line_evictions_left := 0;
end;

-- AXI

-- A write lands and returns its response in one step.
ruleset t: tile_t do
  rule "tile write response"
    tile_write[t].busy
  ==>
  begin
    if tile_write[t].has_depth then
      mem_depth[t] := tile_write[t].depth;
    endif;
    if tile_write[t].has_stencil then
      mem_stencil[t] := tile_write[t].stencil;
    endif;
    undefine tile_write[t];
    tile_write[t].busy := false;
  end;
endruleset;

rule "metadata write response"
  line_write.busy
==>
begin
  mem_line := line_write.data;
  undefine line_write;
  line_write.busy := false;
end;

-- COMMANDS

rule "clear both planes"
  command = C_NONE & commands_left > 0 & all_retired() & !update.valid
  & !line_write.busy
==>
begin
  free_slot();
  undefine line;
  line.state := M_INVALID;
  line.dirty := false;
  line_write.busy := true;
  for t: tile_t do
    line_write.data[t].lo := CLEAR_TO;
    line_write.data[t].hi := CLEAR_TO;
    line_write.data[t].state := CLEARED;
    line_write.data[t].stencil_cleared := true;
    ref_depth[t] := CLEAR_TO;
    ref_stencil[t] := 0;
  endfor;
  clear_depth := CLEAR_TO;
  commands_left := 0;
end;

ruleset plane: planes_t do
  rule "clear one plane"
    command = C_NONE & commands_left > 0 & all_retired() & !update.valid
  ==>
  begin
    command := C_CLEAR;
    clear_planes := plane;
  end;
endruleset;

-- The kept plane is written back and the slot is dropped before the fields change.
rule "clear write-back"
  command = C_CLEAR & slot.state = S_VALID & !update.valid
  & slot_writes_free(clear_planes = P_STENCIL, clear_planes = P_DEPTH)
==>
begin
  evict(clear_planes = P_STENCIL, clear_planes = P_DEPTH);
end;

rule "clear fields"
  command = C_CLEAR & slot.state = S_INVALID & !update.valid & line.state = M_VALID
==>
begin
  for t: tile_t do
    if clear_planes = P_DEPTH then
      line.entry[t].lo := CLEAR_TO;
      line.entry[t].hi := CLEAR_TO;
      line.entry[t].state := CLEARED;
      ref_depth[t] := CLEAR_TO;
    else
      line.entry[t].stencil_cleared := true;
      ref_stencil[t] := 0;
    endif;
  endfor;
  if clear_planes = P_DEPTH then
    clear_depth := CLEAR_TO;
  endif;
  line.dirty := true;
  command := C_NONE;
  undefine clear_planes;
  commands_left := 0;
end;

rule "flush"
  command = C_NONE & commands_left > 0 & all_retired() & !update.valid
==>
begin
  command := C_FLUSH_WB;
end;

rule "flush tile write-back"
  command = C_FLUSH_WB & slot.state = S_VALID & (slot.depth_dirty | slot.stencil_dirty)
  & !update.valid & slot_writes_free(true, true)
==>
begin
  write_back(true, true);
  if slot.depth_dirty then
    slot.depth_state := STORED;
  endif;
  if slot.stencil_dirty then
    slot.stencil_cleared := false;
  endif;
  slot.depth_dirty := false;
  slot.stencil_dirty := false;
end;

rule "flush metadata write-back"
  command = C_FLUSH_WB & !update.valid
  & !(slot.state = S_VALID & (slot.depth_dirty | slot.stencil_dirty))
  & (line.state != M_VALID | !line.dirty | !line_write.busy)
==>
begin
  if line.state = M_VALID & line.dirty then
    line_write.busy := true;
    line_write.data := line.entry;
    line.dirty := false;
  endif;
  command := C_FLUSH_WAIT;
end;

rule "flush fence"
  command = C_FLUSH_WAIT & !line_write.busy
  & (forall t: tile_t do
       !tile_write[t].busy
     endforall)
==>
begin
  command := C_NONE;
  commands_left := 0;
end;

rule "idle"
  work_done()
==>
begin
end;

-- PROPERTIES

invariant "bounds bracket contents and pending writes"
  forall t: tile_t do
    bounds_lo(t, NONE) <= ref_depth[t] & ref_depth[t] <= bounds_hi(t, NONE)
    & (forall p: prim_t do
         !(writing(p) & prims[p].tile = t & !prims[p].discard)
         | (bounds_lo(t, NONE) <= prims[p].depth & prims[p].depth <= bounds_hi(t, NONE))
       endforall)
  endforall;

invariant "rejected samples fail against the value they meet"
  forall p: prim_t do
    !(issued(p) & prims[p].hiz = H_DONE & prims[p].answer = REJECT & unsettled(p))
    | !passes(func_of(p), prims[p].depth, met_value(p))
  endforall;

invariant "resident tile matches reference"
  !(slot.state = S_VALID | slot.state = S_EVICTING)
  | ((depth_clearing() | isundefined(slot.depth) | slot.depth = ref_depth[slot.tag])
     & (stencil_clearing() | slot.stencil = ref_stencil[slot.tag]));

invariant "memory and metadata match reference"
  forall t: tile_t do
    (depth_held(t) | depth_clearing()
     | (entry_state(t) = CLEARED & ref_depth[t] = clear_depth)
     | (entry_state(t) = STORED & ref_depth[t] = latest_depth(t)))
    & (stencil_held(t) | stencil_clearing()
       | (entry_stencil_cleared(t) & ref_stencil[t] = 0)
       | (!entry_stencil_cleared(t) & ref_stencil[t] = latest_stencil(t)))
  endforall;

invariant "reserved tiles stay resident"
  forall p: prim_t do
    !pinning(p)
    | (slot.tag = prims[p].tile & (slot.state = S_FILLING | slot.state = S_VALID))
  endforall;

liveness "every primitive and command completes"
  work_done();
