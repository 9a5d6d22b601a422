-- ============================================================================
-- hx_lta_msg.m : RMW, hazard and region handover messages
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  NUM_INTEG       : 3;
  NUM_FRAMES      : 2;
  NUM_REGIONS     : 2;
  IQ_DEPTH        : 2;
  TRACKER_ENTRIES : 2;
  CHAN_DEPTH      : 2;
  VALUE_MOD       : 8;
  GARBAGE         : 6;

type
  integ_t        : 0..NUM_INTEG - 1;
  frame_t        : 0..NUM_FRAMES - 1;
  region_t       : 0..NUM_REGIONS - 1;
  value_t        : 0..VALUE_MOD - 1;
  id_t           : 0..1;
  iq_index_t     : 0..IQ_DEPTH - 1;
  iq_count_t     : 0..IQ_DEPTH;
  entry_index_t  : 0..TRACKER_ENTRIES - 1;
  entry_count_t  : 0..TRACKER_ENTRIES;
  chan_index_t   : 0..CHAN_DEPTH - 1;
  chan_count_t   : 0..CHAN_DEPTH;
  done_count_t   : 0..NUM_FRAMES;
  integ_count_t  : 0..NUM_INTEG;

  region_state_t : enum { FREE, ACCUM, CLOSING, READOUT };
  entry_state_t  : enum { READING, WDATA, WRITTEN };

  -- one burst per region, so the region is the address
  burst_t : record
    integ  : integ_t;
    frame  : frame_t;
    region : region_t;
    first  : boolean;
  end;

  entry_t : record
    burst : burst_t;
    state : entry_state_t;
    data  : value_t;
  end;

  ar_t : record
    id     : id_t;
    region : region_t;
  end;

  r_t : record
    region : region_t;
    data   : value_t;
  end;

  w_t : record
    burst : burst_t;
    data  : value_t;
  end;

  ar_queue_t : record
    count : chan_count_t;
    item  : array [chan_index_t] of ar_t;
  end;

  r_queue_t : record
    count : chan_count_t;
    item  : array [chan_index_t] of r_t;
  end;

  w_queue_t : record
    count : chan_count_t;
    item  : array [chan_index_t] of w_t;
  end;

  b_queue_t : record
    count : chan_count_t;
    item  : array [chan_index_t] of burst_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  -- memory
  mem          : array [region_t] of value_t;
  ar_chan      : ar_queue_t;
  rd_pending   : array [id_t] of ar_queue_t;
  r_chan       : array [id_t] of r_queue_t;
  w_chan       : w_queue_t;
  b_chan       : b_queue_t;

  -- hx_lta
  iq_count     : iq_count_t;
  iq           : array [iq_index_t] of burst_t;
  trk_count    : entry_count_t;
  trk          : array [entry_index_t] of entry_t;

  -- hx_dump and hx_readout
  token_integ  : integ_t;
  token_frame  : frame_t;
  tokens_done  : boolean;
  stopped      : boolean;
  region_state : array [region_t] of region_state_t;
  region_integ : array [region_t] of integ_t;
  frames_done  : array [region_t] of done_count_t;
  next_done    : burst_t;
  readout_busy : boolean;
  read_out     : integ_count_t;

-- ----------------------------------------------------------------------------
-- Values
-- ----------------------------------------------------------------------------
function contribution(b : burst_t) : value_t;
begin
  if b.frame = 0 then
    return (b.integ + 1) % VALUE_MOD;
  else
    return 2;
  endif;
end;

function partial_sum(integ : integ_t; frame : frame_t) : value_t;
var sum : 0..VALUE_MOD * NUM_FRAMES;
begin
  sum := integ + 1;
  if frame = 1 then
    sum := sum + 2;
  endif;
  return sum % VALUE_MOD;
end;

-- ----------------------------------------------------------------------------
-- Queue helpers
-- ----------------------------------------------------------------------------
procedure ar_push(var q : ar_queue_t; m : ar_t);
begin
  assert q.count < CHAN_DEPTH "ar queue overflow";
  q.item[q.count] := m;
  q.count := q.count + 1;
end;

procedure ar_pop(var q : ar_queue_t);
begin
  for i : chan_index_t do
    if i < CHAN_DEPTH - 1 then
      q.item[i] := q.item[i + 1];
    endif;
  endfor;
  undefine q.item[CHAN_DEPTH - 1];
  q.count := q.count - 1;
end;

procedure r_push(var q : r_queue_t; m : r_t);
begin
  assert q.count < CHAN_DEPTH "r queue overflow";
  q.item[q.count] := m;
  q.count := q.count + 1;
end;

procedure r_pop(var q : r_queue_t);
begin
  for i : chan_index_t do
    if i < CHAN_DEPTH - 1 then
      q.item[i] := q.item[i + 1];
    endif;
  endfor;
  undefine q.item[CHAN_DEPTH - 1];
  q.count := q.count - 1;
end;

procedure w_push(var q : w_queue_t; m : w_t);
begin
  assert q.count < CHAN_DEPTH "w queue overflow";
  q.item[q.count] := m;
  q.count := q.count + 1;
end;

procedure w_pop(var q : w_queue_t);
begin
  for i : chan_index_t do
    if i < CHAN_DEPTH - 1 then
      q.item[i] := q.item[i + 1];
    endif;
  endfor;
  undefine q.item[CHAN_DEPTH - 1];
  q.count := q.count - 1;
end;

procedure b_push(var q : b_queue_t; m : burst_t);
begin
  assert q.count < CHAN_DEPTH "b queue overflow";
  q.item[q.count] := m;
  q.count := q.count + 1;
end;

procedure b_pop(var q : b_queue_t);
begin
  for i : chan_index_t do
    if i < CHAN_DEPTH - 1 then
      q.item[i] := q.item[i + 1];
    endif;
  endfor;
  undefine q.item[CHAN_DEPTH - 1];
  q.count := q.count - 1;
end;

-- ----------------------------------------------------------------------------
-- Tracker lookups
-- ----------------------------------------------------------------------------
function tracker_hit(region : region_t) : boolean;
begin
  for i : entry_index_t do
    if i < trk_count & trk[i].burst.region = region then
      return true;
    endif;
  endfor;
  return false;
end;

function oldest_reading() : entry_count_t;
begin
  for i : entry_index_t do
    if i < trk_count & trk[i].state = READING then
      return i;
    endif;
  endfor;
  return TRACKER_ENTRIES;
end;

function oldest_unwritten() : entry_count_t;
begin
  for i : entry_index_t do
    if i < trk_count & trk[i].state != WRITTEN then
      return i;
    endif;
  endfor;
  return TRACKER_ENTRIES;
end;

function all_done() : boolean;
begin
  return tokens_done & stopped & read_out = NUM_INTEG;
end;

-- ----------------------------------------------------------------------------
-- hx_dump: tokens, regions, handover
-- ----------------------------------------------------------------------------
rule "token"
  !tokens_done & iq_count < IQ_DEPTH &
  (token_frame != 0 | region_state[token_integ % NUM_REGIONS] = FREE)
==>
var r : region_t;
    b : burst_t;
begin
  r := token_integ % NUM_REGIONS;
  if token_frame = 0 then
    if token_integ > 0 then
      assert region_state[(token_integ - 1) % NUM_REGIONS] = ACCUM "closing a region not in ACCUM";
      region_state[(token_integ - 1) % NUM_REGIONS] := CLOSING;
    endif;
    region_state[r] := ACCUM;
    region_integ[r] := token_integ;
    frames_done[r] := 0;
  endif;

  b.integ := token_integ;
  b.frame := token_frame;
  b.region := r;
  b.first := token_frame = 0;
  iq[iq_count] := b;
  iq_count := iq_count + 1;

  if token_frame = NUM_FRAMES - 1 then
    token_frame := 0;
    if token_integ = NUM_INTEG - 1 then
      tokens_done := true;
    else
      token_integ := token_integ + 1;
    endif;
  else
    token_frame := token_frame + 1;
  endif;
end;

rule "stop"
  tokens_done & !stopped
==>
begin
  assert region_state[(NUM_INTEG - 1) % NUM_REGIONS] = ACCUM "stop with no region in ACCUM";
  region_state[(NUM_INTEG - 1) % NUM_REGIONS] := CLOSING;
  stopped := true;
end;

-- frame_done is a pulse that hx_dump takes in the same cycle
procedure frame_done(b : burst_t);
var r : region_t;
begin
  assert b = next_done "frame_done out of frame order";
  r := b.region;
  assert (region_state[r] = ACCUM | region_state[r] = CLOSING) & region_integ[r] = b.integ
    "frame_done for a region that does not own the frame";
  frames_done[r] := frames_done[r] + 1;
  if b.frame = NUM_FRAMES - 1 then
    next_done.frame := 0;
    if b.integ < NUM_INTEG - 1 then
      next_done.integ := b.integ + 1;
      next_done.region := (b.integ + 1) % NUM_REGIONS;
    endif;
  else
    next_done.frame := b.frame + 1;
  endif;
  next_done.first := next_done.frame = 0;
end;

ruleset r : region_t do
  rule "close"
    region_state[r] = CLOSING & frames_done[r] = NUM_FRAMES &
    region_state[(r + 1) % NUM_REGIONS] != READOUT
  ==>
  begin
    region_state[r] := READOUT;
  end;

  rule "readout request"
    region_state[r] = READOUT & !readout_busy & ar_chan.count < CHAN_DEPTH
  ==>
  var m : ar_t;
  begin
    m.id := 1;
    m.region := r;
    ar_push(ar_chan, m);
    readout_busy := true;
  end;
endruleset;

rule "readout data"
  r_chan[1].count > 0
==>
var m : r_t;
begin
  m := r_chan[1].item[0];
  r_pop(r_chan[1]);
  assert readout_busy "readout data with no readout read";
  assert region_state[m.region] = READOUT "readout data for a region not in READOUT";
  assert m.data = partial_sum(region_integ[m.region], NUM_FRAMES - 1) "readout sum wrong";
  readout_busy := false;
  region_state[m.region] := FREE;
  undefine region_integ[m.region];
  frames_done[m.region] := 0;
  read_out := read_out + 1;
end;

-- ----------------------------------------------------------------------------
-- hx_lta: issue, read data, write, response
-- ----------------------------------------------------------------------------
rule "issue"
  iq_count > 0 & trk_count < TRACKER_ENTRIES & !tracker_hit(iq[0].region) &
  (iq[0].first | ar_chan.count < CHAN_DEPTH)
==>
var b : burst_t;
    m : ar_t;
begin
  b := iq[0];
  for i : iq_index_t do
    if i < IQ_DEPTH - 1 then
      iq[i] := iq[i + 1];
    endif;
  endfor;
  undefine iq[IQ_DEPTH - 1];
  iq_count := iq_count - 1;

  trk[trk_count].burst := b;
  if b.first then
    trk[trk_count].state := WDATA;
    trk[trk_count].data := contribution(b);
  else
    trk[trk_count].state := READING;
    m.id := 0;
    m.region := b.region;
    ar_push(ar_chan, m);
  endif;
  trk_count := trk_count + 1;
end;

rule "rmw data"
  r_chan[0].count > 0
==>
var m : r_t;
    i : entry_count_t;
begin
  m := r_chan[0].item[0];
  r_pop(r_chan[0]);
  i := oldest_reading();
  assert i < TRACKER_ENTRIES "read data with no RMW read outstanding";
  assert trk[i].burst.region = m.region "read data for another burst";
  trk[i].data := (m.data + contribution(trk[i].burst)) % VALUE_MOD;
  trk[i].state := WDATA;
end;

rule "write"
  oldest_unwritten() < TRACKER_ENTRIES & w_chan.count < CHAN_DEPTH
==>
var i : entry_count_t;
    m : w_t;
begin
  i := oldest_unwritten();
  if trk[i].state = WDATA then
    m.burst := trk[i].burst;
    m.data := trk[i].data;
    w_push(w_chan, m);
    trk[i].state := WRITTEN;
  endif;
end;

rule "write response"
  b_chan.count > 0
==>
var b : burst_t;
begin
  b := b_chan.item[0];
  b_pop(b_chan);
  assert trk_count > 0 "write response with no write outstanding";
  assert trk[0].state = WRITTEN "write response before the oldest entry was written";
  assert trk[0].burst = b "write response out of allocation order";
  assert trk[0].data = partial_sum(b.integ, b.frame) "update lost or counted twice";
  for i : entry_index_t do
    if i < TRACKER_ENTRIES - 1 then
      trk[i] := trk[i + 1];
    endif;
  endfor;
  undefine trk[TRACKER_ENTRIES - 1];
  trk_count := trk_count - 1;
  frame_done(b);
end;

-- ----------------------------------------------------------------------------
-- Memory: in order within an ID, any order across IDs and channels
-- ----------------------------------------------------------------------------
rule "memory accepts read"
  ar_chan.count > 0 & rd_pending[ar_chan.item[0].id].count < CHAN_DEPTH
==>
begin
  ar_push(rd_pending[ar_chan.item[0].id], ar_chan.item[0]);
  ar_pop(ar_chan);
end;

ruleset id : id_t do
  rule "memory reads"
    rd_pending[id].count > 0 & r_chan[id].count < CHAN_DEPTH
  ==>
  var a : ar_t;
      m : r_t;
  begin
    a := rd_pending[id].item[0];
    if id = 1 then
      assert region_state[a.region] = READOUT "readout read of a region not in READOUT";
    else
      assert region_state[a.region] = ACCUM | region_state[a.region] = CLOSING
        "RMW read of a region not accumulating";
    endif;
    m.region := a.region;
    m.data := mem[a.region];
    r_push(r_chan[id], m);
    ar_pop(rd_pending[id]);
  end;
endruleset;

rule "memory writes"
  w_chan.count > 0 & b_chan.count < CHAN_DEPTH
==>
var m : w_t;
begin
  m := w_chan.item[0];
  assert (region_state[m.burst.region] = ACCUM | region_state[m.burst.region] = CLOSING) &
         region_integ[m.burst.region] = m.burst.integ
    "write to a region that does not own the burst";
  mem[m.burst.region] := m.data;
  b_push(b_chan, m.burst);
  w_pop(w_chan);
end;

-- ----------------------------------------------------------------------------
-- Start, end and properties
-- ----------------------------------------------------------------------------
procedure initialize();
begin
  undefine ar_chan;
  undefine rd_pending;
  undefine r_chan;
  undefine w_chan;
  undefine b_chan;
  undefine iq;
  undefine trk;
  undefine region_integ;
  ar_chan.count := 0;
  for id : id_t do
    rd_pending[id].count := 0;
    r_chan[id].count := 0;
  endfor;
  w_chan.count := 0;
  b_chan.count := 0;
  iq_count := 0;
  trk_count := 0;
  for r : region_t do
    mem[r] := GARBAGE;
    region_state[r] := FREE;
    frames_done[r] := 0;
  endfor;
  token_integ := 0;
  token_frame := 0;
  tokens_done := false;
  stopped := false;
  next_done.integ := 0;
  next_done.frame := 0;
  next_done.region := 0;
  next_done.first := true;
  readout_busy := false;
  read_out := 0;
end;

startstate "reset"
  initialize();
end;

-- A finished run starts over, so that only a state with no way forward is a deadlock.
rule "restart"
  all_done()
==>
begin
  initialize();
end;

invariant "one tracker entry per address"
  forall i : entry_index_t do
    forall j : entry_index_t do
      (i < trk_count & j < trk_count & i != j) -> trk[i].burst.region != trk[j].burst.region
    end
  end;

invariant "at most one region in READOUT"
  !(region_state[0] = READOUT & region_state[1] = READOUT);

liveness "every integration is read out"
  all_done();
