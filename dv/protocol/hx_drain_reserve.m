-- ============================================================================
-- hx_drain_reserve.m : drain reservation, head to packer, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
-- TAIL is HEAD_LEAD + STAGES, as HX_DRAIN_TAIL is the head lead plus the six
-- cycles from chunk buffer read to accumulate. TAIL stays below one burst and
-- a unit is longer than the tail, as in the shipped sizes.
const
  NUM_ENG         : 2;
  LANES           : 2;
  BEATS           : 2;
  BURST_CELLS     : LANES * BEATS;
  CELLS           : 2 * BURST_CELLS;
  LAST_BURST_CELL : CELLS - BURST_CELLS;
  STAGES          : 2;
  HEAD_LEAD       : 1;
  TAIL            : HEAD_LEAD + STAGES;
  PASSES          : CELLS;
  HOLD_PASS       : PASSES - 1 - HEAD_LEAD;
  CB_SLOTS        : 2;
  TRK_ENTRIES     : 2;
  QUEUE_DEPTH     : NUM_ENG * CB_SLOTS + TRK_ENTRIES;
  FRAME_MOD       : 4;
  FRAME_WINDOW    : 2;

type
  eng_t      : 0..NUM_ENG - 1;
  cell_t     : 0..CELLS - 1;
  left_t     : 0..CELLS + 1;
  pass_t     : 0..PASSES - 1;
  stage_t    : 1..STAGES;
  slot_t     : 0..CB_SLOTS - 1;
  slot_cnt_t : 0..CB_SLOTS;
  frame_t    : 0..FRAME_MOD - 1;
  set_t      : 0..1;
  choice_t   : 0..3;
  eng_cnt_t  : 0..NUM_ENG;
  q_idx_t    : 0..QUEUE_DEPTH - 1;
  q_cnt_t    : 0..QUEUE_DEPTH;
  trk_cnt_t  : 0..TRK_ENTRIES;

  -- unit of the head: engines active and the frame_last bit of each tag
  unit_t : record
    active     : array [eng_t] of boolean;
    frame_last : array [eng_t] of boolean;
  end;

  -- one pass stage, only the unit's last pass is tracked
  pass_stage_t : record
    last : boolean;
    unit : unit_t;
  end;

  tile_t : record
    shadow_full       : boolean;
    shadow_final      : boolean;
    shadow_frame_last : boolean;
    read_cell         : cell_t;
    out_valid         : boolean;
    out_cell          : cell_t;
    out_last          : boolean;
    out_frame_last    : boolean;
    tail              : boolean;
  end;

  desc_t : record
    engine    : eng_t;
    set       : set_t;
    frame     : frame_t;
    frame_end : boolean;
  end;

  pack_t : record
    -- acceptance and slot ring
    ready          : boolean;
    room           : boolean;
    next_cell      : cell_t;
    burst_open     : boolean;
    frame          : frame_t;
    slot_tail      : slot_t;
    slot_count     : slot_cnt_t;
    burst_slot     : slot_t;
    -- D0 drain register
    d0_valid       : boolean;
    d0_cell        : cell_t;
    d0_slot        : slot_t;
    d0_frame       : frame_t;
    d0_frame_last  : boolean;
    -- D1 lane, CB write register
    cbw_valid      : boolean;
    cbw_burst_end  : boolean;
    cbw_unit_end   : boolean;
    cbw_slot       : slot_t;
    cbw_frame      : frame_t;
    cbw_frame_last : boolean;
    -- D3 completion register
    cmp_valid      : boolean;
    cmp            : desc_t;
  end;

  -- issue queue and tracker in push order, selected entries at the front
  entry_t : record
    engine : eng_t;
    set    : set_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  -- hx_opnet consumer and engine stages
  time_reg        : pass_t;
  head_unit       : unit_t;
  ended           : array [eng_t] of boolean;
  stage           : array [stage_t] of pass_stage_t;

  tile            : array [eng_t] of tile_t;
  pack            : array [eng_t] of pack_t;

  -- completion arbiter, queue, tracker and frame counters
  last_grant      : eng_t;
  q               : array [q_idx_t] of entry_t;
  q_count         : q_cnt_t;
  selected        : trk_cnt_t;
  out_cnt         : array [set_t] of q_cnt_t;
  end_cnt         : array [set_t] of eng_cnt_t;
  done_frame      : frame_t;
  frame_done      : boolean;

  -- checker state
  covered         : array [eng_t] of boolean;
  queued_frame    : frame_t;
  queued_ends     : eng_cnt_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function frame_diff(a : frame_t; b : frame_t) : frame_t;
begin
  return (a + FRAME_MOD - b) % FRAME_MOD;
end;

function next_cell_of(c : cell_t) : cell_t;
begin
  return (c + 1) % CELLS;
end;

-- Frames are kept relative to the done frame, which the RTL compares only as
-- differences. When a frame is done every frame number steps back by one and
-- the two counter sets swap, so done_frame and its set stay 0.
function older(f : frame_t) : frame_t;
begin
  assert f != 0 "done frame still in the pipeline";
  return f - 1;
end;

procedure renumber();
var count : q_cnt_t;
    ends  : eng_cnt_t;
begin
  for e : eng_t do
    pack[e].frame := older(pack[e].frame);
    if pack[e].d0_valid then
      pack[e].d0_frame := older(pack[e].d0_frame);
    endif;
    if pack[e].cbw_valid then
      pack[e].cbw_frame := older(pack[e].cbw_frame);
    endif;
    if pack[e].cmp_valid then
      pack[e].cmp.frame := older(pack[e].cmp.frame);
      pack[e].cmp.set := 1 - pack[e].cmp.set;
    endif;
  endfor;
  for i : q_idx_t do
    if i < q_count then
      q[i].set := 1 - q[i].set;
    endif;
  endfor;
  queued_frame := older(queued_frame);
  count := out_cnt[0];
  out_cnt[0] := out_cnt[1];
  out_cnt[1] := count;
  ends := end_cnt[0];
  end_cnt[0] := end_cnt[1];
  end_cnt[1] := ends;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle: every register is computed from the values before the edge
-- ----------------------------------------------------------------------------
procedure cycle(bubble : boolean; next_unit : unit_t; sel : boolean; ret : boolean);
var
  nt          : array [eng_t] of tile_t;
  np          : array [eng_t] of pack_t;
  reserve     : array [eng_t] of boolean;
  accept      : array [eng_t] of boolean;
  cb_free     : array [eng_t] of boolean;
  frame_next  : array [eng_t] of frame_t;
  ahead       : array [eng_t] of frame_t;
  slowest     : frame_t;
  at_hold     : boolean;
  shut        : boolean;
  transfer    : array [eng_t] of boolean;
  transfer_unit : unit_t;
  done_now    : boolean;
  read        : boolean;
  final_read  : boolean;
  left        : left_t;
  c           : cell_t;
  burst_start : boolean;
  burst_end   : boolean;
  open_next   : boolean;
  cell_next   : cell_t;
  found       : boolean;
  g           : eng_t;
  e2          : eng_t;
  push        : desc_t;
  pushed      : boolean;
  complete    : boolean;
  s           : set_t;
  d           : desc_t;
  entry       : entry_t;
begin
  nt := tile;
  np := pack;

  -- head: hold pass, reservation and pass read
  at_hold := !bubble & time_reg = HOLD_PASS;
  shut := false;
  for e : eng_t do
    if head_unit.active[e] & !(tile[e].tail & pack[e].room) then
      shut := true;
    endif;
  endfor;
  for e : eng_t do
    reserve[e] := at_hold & !shut & head_unit.active[e];
  endfor;

  -- engine stages; the last pass transfers in the accumulate stage
  for e : eng_t do
    transfer[e] := false;
  endfor;
  if stage[STAGES].last then
    transfer_unit := stage[STAGES].unit;
    for e : eng_t do
      transfer[e] := transfer_unit.active[e];
    endfor;
  endif;
  for k : stage_t do
    if k < STAGES then
      stage[STAGES - k + 1] := stage[STAGES - k];
    endif;
  endfor;
  if !bubble & !(at_hold & shut) then
    if time_reg = PASSES - 1 then
      stage[1].last := true;
      stage[1].unit := head_unit;
      time_reg := 0;
      head_unit := next_unit;
    else
      undefine stage[1];
      stage[1].last := false;
      time_reg := time_reg + 1;
    endif;
  else
    undefine stage[1];
    stage[1].last := false;
  endif;

  -- packer acceptance, from the registers before the edge
  for e : eng_t do
    accept[e] := tile[e].out_valid & pack[e].ready;
  endfor;

  -- tile drain
  for e : eng_t do
    read := tile[e].shadow_full & (!tile[e].out_valid | pack[e].ready);
    final_read := read & tile[e].shadow_final;
    if transfer[e] then
      assert !tile[e].shadow_full | final_read "shadow load into an occupied shadow bank";
      nt[e].shadow_full := true;
      nt[e].shadow_frame_last := transfer_unit.frame_last[e];
    elsif final_read then
      nt[e].shadow_full := false;
      undefine nt[e].shadow_frame_last;
    endif;
    if final_read then
      nt[e].read_cell := 0;
    elsif read then
      nt[e].read_cell := tile[e].read_cell + 1;
    endif;
    nt[e].shadow_final := nt[e].shadow_full & nt[e].read_cell = CELLS - 1;
    if read then
      nt[e].out_valid := true;
      nt[e].out_cell := tile[e].read_cell;
      nt[e].out_last := tile[e].shadow_final;
      nt[e].out_frame_last := tile[e].shadow_frame_last;
    elsif pack[e].ready then
      nt[e].out_valid := false;
      undefine nt[e].out_cell;
      undefine nt[e].out_last;
      undefine nt[e].out_frame_last;
    endif;
    left := 0;
    if nt[e].shadow_full then
      left := CELLS - nt[e].read_cell;
    endif;
    if nt[e].out_valid then
      left := left + 1;
    endif;
    nt[e].tail := left <= TAIL;
  endfor;

  -- completion arbiter, round robin, one push a cycle
  found := false;
  g := last_grant;
  for k : eng_t do
    e2 := (last_grant + 1 + k) % NUM_ENG;
    if !found & pack[e2].cmp_valid then
      found := true;
      g := e2;
    endif;
  endfor;
  pushed := found;
  if found then
    push := pack[g].cmp;
    last_grant := g;
  endif;

  -- frame completion test, from the counters before the edge
  s := done_frame % 2;
  done_now := end_cnt[s] = NUM_ENG & out_cnt[s] = 0;

  -- add path select frees the oldest burst's CB slot, a response retires it
  for e : eng_t do
    cb_free[e] := false;
  endfor;
  if ret then
    assert selected > 0 "write response with no write outstanding";
    entry := q[0];
    for i : q_idx_t do
      if i + 1 < q_count then
        q[i] := q[i + 1];
      else
        undefine q[i];
      endif;
    endfor;
    q_count := q_count - 1;
    selected := selected - 1;
    out_cnt[entry.set] := out_cnt[entry.set] - 1;
  endif;
  if sel then
    assert selected < q_count & selected < TRK_ENTRIES "select with no burst issued";
    cb_free[q[selected].engine] := true;
    selected := selected + 1;
  endif;

  -- packer, slot ring and frame barrier
  for e : eng_t do
    frame_next[e] := pack[e].frame;
    if accept[e] & tile[e].out_last & tile[e].out_frame_last then
      frame_next[e] := (pack[e].frame + 1) % FRAME_MOD;
    endif;
    ahead[e] := frame_diff(frame_next[e], done_frame);
  endfor;
  slowest := ahead[0];
  for e : eng_t do
    if ahead[e] < slowest then
      slowest := ahead[e];
    endif;
  endfor;

  for e : eng_t do
    if accept[e] then
      c := tile[e].out_cell;
      burst_start := c % BURST_CELLS = 0;
      burst_end := c % BURST_CELLS = BURST_CELLS - 1;
      open_next := !burst_end;
      cell_next := next_cell_of(c);
      assert c = pack[e].next_cell "drain cell out of order";
    else
      burst_start := false;
      open_next := pack[e].burst_open;
      cell_next := pack[e].next_cell;
    endif;

    if burst_start then
      assert pack[e].slot_count < CB_SLOTS | cb_free[e] "burst opened with no free CB slot";
      np[e].slot_tail := (pack[e].slot_tail + 1) % CB_SLOTS;
      np[e].burst_slot := pack[e].slot_tail;
      if !cb_free[e] then
        np[e].slot_count := pack[e].slot_count + 1;
      endif;
    elsif cb_free[e] then
      assert pack[e].slot_count > 0 "CB slot freed from an empty ring";
      np[e].slot_count := pack[e].slot_count - 1;
    endif;
    if !open_next then
      undefine np[e].burst_slot;
    endif;

    np[e].burst_open := open_next;
    np[e].frame := frame_next[e];
    np[e].next_cell := cell_next;
    np[e].ready := open_next |
                   (pack[e].slot_count != CB_SLOTS & ahead[e] <= slowest & ahead[e] < FRAME_WINDOW);
    np[e].room := cell_next = 0 | cell_next > LAST_BURST_CELL;

    -- D0
    np[e].d0_valid := accept[e];
    if accept[e] then
      np[e].d0_cell := tile[e].out_cell;
      np[e].d0_frame := pack[e].frame;
      np[e].d0_frame_last := tile[e].out_frame_last;
      if burst_start then
        np[e].d0_slot := pack[e].slot_tail;
      else
        np[e].d0_slot := pack[e].burst_slot;
      endif;
    else
      undefine np[e].d0_cell;
      undefine np[e].d0_frame;
      undefine np[e].d0_frame_last;
      undefine np[e].d0_slot;
    endif;

    -- D1 lane: a full beat goes to the CB write register
    np[e].cbw_valid := false;
    if pack[e].d0_valid then
      np[e].cbw_valid := pack[e].d0_cell % LANES = LANES - 1;
    endif;
    if np[e].cbw_valid then
      np[e].cbw_burst_end := pack[e].d0_cell % BURST_CELLS = BURST_CELLS - 1;
      np[e].cbw_unit_end := pack[e].d0_cell >= LAST_BURST_CELL;
      np[e].cbw_slot := pack[e].d0_slot;
      np[e].cbw_frame := pack[e].d0_frame;
      np[e].cbw_frame_last := pack[e].d0_frame_last;
    else
      undefine np[e].cbw_burst_end;
      undefine np[e].cbw_unit_end;
      undefine np[e].cbw_slot;
      undefine np[e].cbw_frame;
      undefine np[e].cbw_frame_last;
    endif;

    -- D2 CB write and D3 completion
    complete := false;
    if pack[e].cbw_valid then
      complete := pack[e].cbw_burst_end;
    endif;
    if complete then
      assert !pack[e].cmp_valid | (pushed & g = e) "burst completed over a pending completion";
      np[e].cmp_valid := true;
      d.engine := e;
      d.set := pack[e].cbw_frame % 2;
      d.frame := pack[e].cbw_frame;
      d.frame_end := pack[e].cbw_frame_last & pack[e].cbw_unit_end;
      np[e].cmp := d;
    elsif pushed & g = e then
      np[e].cmp_valid := false;
      undefine np[e].cmp;
    endif;
  endfor;

  -- issue queue push and frame counters
  if pushed then
    assert frame_diff(push.frame, done_frame) < FRAME_WINDOW "frame counter set still in use";
    assert push.frame = queued_frame "burst of a later frame queued ahead of an earlier frame";
    assert q_count < QUEUE_DEPTH "issue queue overflow";
    q[q_count].engine := push.engine;
    q[q_count].set := push.set;
    q_count := q_count + 1;
    out_cnt[push.set] := out_cnt[push.set] + 1;
    if push.frame_end then
      end_cnt[push.set] := end_cnt[push.set] + 1;
      if queued_ends = NUM_ENG - 1 then
        queued_ends := 0;
        queued_frame := (queued_frame + 1) % FRAME_MOD;
      else
        queued_ends := queued_ends + 1;
      endif;
    endif;
  endif;

  -- frame completion, registered
  frame_done := done_now;
  if done_now then
    end_cnt[s] := 0;
  endif;

  -- reservation checker, as a_covered_ready and the requester rules
  for e : eng_t do
    if reserve[e] & pack[e].next_cell != 0 then
      assert CELLS - pack[e].next_cell <= TAIL "reservation with more than the tail left";
      assert !covered[e] "second reservation in one drain";
    endif;
    if covered[e] | (reserve[e] & pack[e].next_cell != 0) then
      assert pack[e].ready "ready low for a reserved cell";
    endif;
    if pack[e].burst_open then
      assert pack[e].ready "open burst refused";
    endif;
    if accept[e] & tile[e].out_last then
      covered[e] := false;
    elsif reserve[e] & pack[e].next_cell != 0 then
      covered[e] := true;
    endif;
  endfor;

  tile := nt;
  pack := np;
  if done_now then
    renumber();
  endif;
end;

-- ----------------------------------------------------------------------------
-- Environment: head bubbles, frame ends and the memory's progress
-- ----------------------------------------------------------------------------
-- The next unit is chosen as its first pass is read. Each engine ends every
-- frame with exactly one frame_last unit, and a frame ends once all have.
function unit_ok(next_unit : unit_t) : boolean;
var done : array [eng_t] of boolean;
begin
  for e : eng_t do
    done[e] := ended[e] | head_unit.frame_last[e];
  endfor;
  if done[0] & done[1] then
    done[0] := false;
    done[1] := false;
  endif;
  return forall e : eng_t do !(next_unit.active[e] & done[e]) end;
end;

procedure end_unit();
begin
  for e : eng_t do
    ended[e] := ended[e] | head_unit.frame_last[e];
  endfor;
  if ended[0] & ended[1] then
    ended[0] := false;
    ended[1] := false;
  endif;
end;

-- Unit choices: 0 both engines, 1 both engines ending their frame, 2 engine 0
-- alone, 3 engine 1 alone. Frames that end on one engine before the other
-- are left out to keep the run within five minutes.
function choice_unit(c : choice_t) : unit_t;
var next_unit : unit_t;
begin
  next_unit.active[0] := c != 3;
  next_unit.active[1] := c != 2;
  next_unit.frame_last[0] := c = 1;
  next_unit.frame_last[1] := c = 1;
  return next_unit;
end;

-- The consumer waits for chunk data only at a chunk boundary. A wait before a
-- unit's first pass is modelled. A wait between the hold pass and the last
-- pass added no state when tried, so it is left out.
ruleset bubble : boolean; sel : boolean; ret : boolean do
  rule "cycle"
    (bubble ? time_reg = 0 : time_reg != PASSES - 1) &
    (!sel | (selected < q_count & selected < TRK_ENTRIES)) &
    (!ret | selected > 0)
  ==>
  begin
    cycle(bubble, head_unit, sel, ret);
  end;
endruleset;

ruleset c : choice_t; sel : boolean; ret : boolean do
  rule "last pass"
    time_reg = PASSES - 1 &
    (!sel | (selected < q_count & selected < TRK_ENTRIES)) &
    (!ret | selected > 0) &
    unit_ok(choice_unit(c))
  ==>
  begin
    end_unit();
    cycle(false, choice_unit(c), sel, ret);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Reset state
-- ----------------------------------------------------------------------------
ruleset c : choice_t do
  startstate "reset"
    undefine time_reg;
    time_reg := 0;
    for e : eng_t do
      ended[e] := false;
    endfor;
    head_unit := choice_unit(c);
    for k : stage_t do
      undefine stage[k];
      stage[k].last := false;
    endfor;
    undefine tile;
    undefine pack;
    for e : eng_t do
      tile[e].shadow_full := false;
      tile[e].shadow_final := false;
      tile[e].read_cell := 0;
      tile[e].out_valid := false;
      tile[e].tail := true;
      pack[e].ready := true;
      pack[e].room := true;
      pack[e].next_cell := 0;
      pack[e].burst_open := false;
      pack[e].frame := 0;
      pack[e].slot_tail := 0;
      pack[e].slot_count := 0;
      pack[e].d0_valid := false;
      pack[e].cbw_valid := false;
      pack[e].cmp_valid := false;
      covered[e] := false;
    endfor;
    last_grant := 0;
    undefine q;
    q_count := 0;
    selected := 0;
    for s : set_t do
      out_cnt[s] := 0;
      end_cnt[s] := 0;
    endfor;
    done_frame := 0;
    frame_done := false;
    queued_frame := 0;
    queued_ends := 0;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "covered engine has ready high"
  forall e : eng_t do
    covered[e] -> pack[e].ready
  end;

invariant "CB ring count within its slots"
  forall e : eng_t do
    pack[e].slot_count <= CB_SLOTS
  end;

liveness "frames keep completing"
  frame_done;
