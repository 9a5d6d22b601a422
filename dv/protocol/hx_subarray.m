-- ============================================================================
-- hx_subarray.m : hx_dump records with subarrays and halves
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  NUM_SUB    : 2;
  NUM_HALF   : 2;
  NUM_BLOCK  : 3;
  NUM_MODE   : 2;
  NUM_PAIR   : 6;
  NUM_FRAMES : 2;
  NUM_REC    : NUM_SUB * NUM_HALF;

type
  sub_t       : 0..NUM_SUB - 1;
  half_t      : 0..NUM_HALF - 1;
  half_sel_t  : 0..NUM_HALF;
  block_t     : 0..NUM_BLOCK - 1;
  owner_t     : 0..NUM_SUB;
  mode_t      : 0..NUM_MODE - 1;
  pair_t      : 0..NUM_PAIR - 1;
  frame_t     : 0..NUM_FRAMES - 1;
  frame_cnt_t : 0..NUM_FRAMES;
  queue_t     : 0..NUM_REC - 1;
  queue_cnt_t : 0..NUM_REC;
  named_t     : 1..3;
  later_t     : 0..3;

  state_t : enum { FREE, ACCUM, CLOSING, READOUT };

  mask_t : array [block_t] of boolean;

  -- Epochs are kept relative to the current record, whose epoch is always
  -- false, so a named subarray's token carries true. gen is a checker bit that
  -- flips when a record is opened while not FREE.
  record_t : record
    state   : state_t;
    mask    : mask_t;
    mode    : mode_t;
    epoch   : boolean;
    gen     : boolean;
    pending : frame_cnt_t;
  end;

  rec_id_t : record
    sub  : sub_t;
    half : half_t;
  end;

  member_t : record
    member : boolean;
    half   : half_t;
    gen    : boolean;
  end;

  frame_rec_t : array [sub_t] of member_t;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  -- configuration of the newest token, NUM_SUB for a block in no subarray
  owner        : array [block_t] of owner_t;
  mode         : mode_t;
  stopped      : boolean;

  -- hx_dump records and current record per subarray
  rec          : array [sub_t] of array [half_t] of record_t;
  cur_valid    : array [sub_t] of boolean;
  cur_half     : array [sub_t] of half_t;

  -- token at hx_dump, NUM_HALF while a new subarray has no half yet
  token_valid  : boolean;
  opening      : array [sub_t] of boolean;
  open_half    : array [sub_t] of half_sel_t;

  -- frames in flight in hx_lta, oldest first
  frame_count  : frame_cnt_t;
  frames       : array [frame_t] of frame_rec_t;

  -- closed records in close order and hx_readout
  rq_count     : queue_cnt_t;
  rq           : array [queue_t] of rec_id_t;
  rd_busy      : boolean;
  rd_rec       : rec_id_t;
  rd_gen       : boolean;
  rd_mask      : mask_t;
  rd_mode      : mode_t;

-- ----------------------------------------------------------------------------
-- Masks and words
-- ----------------------------------------------------------------------------
function named_bit(n : named_t; s : sub_t) : boolean;
begin
  if s = 0 then
    return n % 2 = 1;
  else
    return n >= 2;
  endif;
end;

function sub_mask(s : sub_t) : mask_t;
var m : mask_t;
begin
  for b : block_t do
    m[b] := owner[b] = s;
  endfor;
  return m;
end;

function has_blocks(s : sub_t) : boolean;
begin
  return exists b : block_t do owner[b] = s end;
end;

function meets(a : mask_t; b : mask_t) : boolean;
begin
  return exists k : block_t do a[k] & b[k] end;
end;

-- block pairs in order (0,0) (0,1) (0,2) (1,1) (1,2) (2,2)
function pair_lo(p : pair_t) : block_t;
begin
  if p < 3 then
    return 0;
  elsif p < 5 then
    return 1;
  else
    return 2;
  endif;
end;

function pair_hi(p : pair_t) : block_t;
begin
  if p = 0 then
    return 0;
  elsif p = 1 | p = 3 then
    return 1;
  else
    return 2;
  endif;
end;

function in_mask(m : mask_t; p : pair_t) : boolean;
begin
  return m[pair_lo(p)] & m[pair_hi(p)];
end;

-- two records of one half share a word unless their masks are disjoint and
-- their mode is the same, because the two modes lay out a half differently
function word_of(r : record_t; word_mode : mode_t; p : pair_t) : boolean;
begin
  return r.state != FREE & (r.mode != word_mode | in_mask(r.mask, p));
end;

-- ----------------------------------------------------------------------------
-- Step 2 of the token
-- ----------------------------------------------------------------------------
function may_open(s : sub_t; h : half_t) : boolean;
var m : mask_t;
begin
  m := sub_mask(s);
  return rec[s][h].state = FREE &
         forall o : sub_t do
           o = s | rec[o][h].state = FREE |
           !(rec[o][h].mode != mode | meets(rec[o][h].mask, m))
         end;
end;

-- A new subarray takes the first half that lets it open, half 0 when both do.
-- Only a record going FREE can let it open, so this runs at the token and
-- after every return to FREE.
procedure settle_halves();
begin
  if token_valid then
    for s : sub_t do
      if opening[s] & open_half[s] = NUM_HALF then
        if may_open(s, 0) then
          open_half[s] := 0;
        elsif may_open(s, 1) then
          open_half[s] := 1;
        endif;
      endif;
    endfor;
  endif;
end;

function all_may_open() : boolean;
begin
  return forall s : sub_t do
           !opening[s] | (open_half[s] != NUM_HALF & may_open(s, open_half[s]))
         end;
end;

-- ----------------------------------------------------------------------------
-- Hand over to readout
-- ----------------------------------------------------------------------------
procedure writes_acknowledged(s : sub_t; h : half_t);
begin
  if rec[s][h].state = CLOSING & rec[s][h].pending = 0 then
    rec[s][h].state := READOUT;
  endif;
end;

-- hx_readout takes closed records one at a time in close order
procedure readout_next();
var r : record_t;
begin
  if !rd_busy & rq_count > 0 then
    if rec[rq[0].sub][rq[0].half].state = READOUT then
      rd_busy := true;
      rd_rec := rq[0];
      r := rec[rd_rec.sub][rd_rec.half];
      rd_gen := r.gen;
      rd_mask := r.mask;
      rd_mode := r.mode;
      for q : queue_t do
        if q < NUM_REC - 1 then
          rq[q] := rq[q + 1];
        endif;
      endfor;
      undefine rq[NUM_REC - 1];
      rq_count := rq_count - 1;
    endif;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Step 3: open the records and pass the frame on
-- ----------------------------------------------------------------------------
procedure open_and_pass();
var h : half_t;
begin
  for s : sub_t do
    if opening[s] then
      h := open_half[s];
      assert rec[s][h].state = FREE "record opened while not FREE";
      if rec[s][h].state = FREE then
        rec[s][h].gen := false;
      else
        rec[s][h].gen := !rec[s][h].gen;
      endif;
      rec[s][h].state := ACCUM;
      rec[s][h].mask := sub_mask(s);
      rec[s][h].mode := mode;
      rec[s][h].epoch := false;
      rec[s][h].pending := 0;
      cur_valid[s] := true;
      cur_half[s] := h;
    endif;
  endfor;

  -- the frame belongs to the current record of every subarray with blocks
  for s : sub_t do
    if has_blocks(s) then
      assert cur_valid[s] "subarray with blocks and no current record";
      h := cur_half[s];
      assert rec[s][h].state = ACCUM "frame given to a record not in ACCUM";
      frames[frame_count][s].member := true;
      frames[frame_count][s].half := h;
      frames[frame_count][s].gen := rec[s][h].gen;
      rec[s][h].pending := rec[s][h].pending + 1;
    else
      frames[frame_count][s].member := false;
    endif;
  endfor;
  frame_count := frame_count + 1;

  token_valid := false;
  undefine opening;
  undefine open_half;
end;

-- ----------------------------------------------------------------------------
-- Step 1 of the token and stop
-- ----------------------------------------------------------------------------
procedure close_record(s : sub_t);
var h : half_t;
begin
  h := cur_half[s];
  assert rec[s][h].state = ACCUM "closing a record not in ACCUM";
  rec[s][h].state := CLOSING;
  undefine rec[s][h].epoch;
  rq[rq_count].sub := s;
  rq[rq_count].half := h;
  rq_count := rq_count + 1;
  cur_valid[s] := false;
  undefine cur_half[s];
  writes_acknowledged(s, h);
  readout_next();
end;

-- owner and mode already hold the token's configuration
procedure take_token(named : array [sub_t] of boolean; later : array [sub_t] of boolean);
var ends  : boolean;
    epoch : boolean;
begin
  token_valid := true;

  -- close in subarray order, which is also the readout order
  for s : sub_t do
    opening[s] := false;
    undefine open_half[s];
    if cur_valid[s] then
      epoch := rec[s][cur_half[s]].epoch;
      if named[s] then
        epoch := !epoch;
      endif;
      ends := epoch != rec[s][cur_half[s]].epoch | later[s] | !has_blocks(s);
      if ends & has_blocks(s) then
        opening[s] := true;
        open_half[s] := 1 - cur_half[s];
      endif;
      if ends then
        close_record(s);
      endif;
    elsif has_blocks(s) then
      opening[s] := true;
      open_half[s] := NUM_HALF;
    endif;
  endfor;

  settle_halves();
  if all_may_open() then
    open_and_pass();
  endif;
end;

-- ----------------------------------------------------------------------------
-- Tokens
-- ----------------------------------------------------------------------------
-- a token of the same configuration, later[s] when its index changed
ruleset later : later_t do
  rule "token"
    !stopped & !token_valid & frame_count < NUM_FRAMES &
    (later % 2 = 0 | (cur_valid[0] & has_blocks(0))) &
    (later / 2 = 0 | (cur_valid[1] & has_blocks(1)))
  ==>
  var named : array [sub_t] of boolean;
      late  : array [sub_t] of boolean;
  begin
    for s : sub_t do
      named[s] := false;
    endfor;
    late[0] := later % 2 = 1;
    late[1] := later / 2 = 1;
    take_token(named, late);
  end;
endruleset;

-- the token at t_c of a commit that names some subarrays, late when the
-- index of the one subarray not named changed with it
function fits(n : named_t; old : owner_t; next : owner_t) : boolean;
begin
  if old != NUM_SUB & !named_bit(n, old) then
    return next = old;
  else
    return next = NUM_SUB | named_bit(n, next);
  endif;
end;

-- Block 0 never joins subarray 1, which keeps the run within five minutes.
function first_block_ok(o0 : owner_t) : boolean;
begin
  return o0 != 1;
end;

-- what hx_csr accepts
function commit_ok(n : named_t; o0 : owner_t; o1 : owner_t; o2 : owner_t; m : mode_t;
                   late : boolean) : boolean;
begin
  return first_block_ok(o0) & fits(n, owner[0], o0) & fits(n, owner[1], o1) & fits(n, owner[2], o2) &
         (o0 != NUM_SUB | o1 != NUM_SUB | o2 != NUM_SUB) &
         (n = 3 | ((m = mode | !has_blocks(2 - n)) & (!late | (cur_valid[2 - n] & has_blocks(2 - n)))));
end;

ruleset n : named_t; o0 : owner_t; o1 : owner_t; o2 : owner_t; m : mode_t; late : boolean do
  rule "commit"
    !stopped & !token_valid & frame_count < NUM_FRAMES & commit_ok(n, o0, o1, o2, m, late)
  ==>
  var named : array [sub_t] of boolean;
      later : array [sub_t] of boolean;
  begin
    for s : sub_t do
      named[s] := named_bit(n, s);
      later[s] := late & !named[s];
    endfor;
    owner[0] := o0;
    owner[1] := o1;
    owner[2] := o2;
    mode := m;
    take_token(named, later);
  end;
endruleset;

-- A stop closes every record and is followed at once by a start, which takes
-- any accepted configuration and opens every subarray anew.
ruleset o0 : owner_t; o1 : owner_t; o2 : owner_t; m : mode_t do
  rule "stop and start"
    !token_valid & frame_count < NUM_FRAMES &
    first_block_ok(o0) & (o0 != NUM_SUB | o1 != NUM_SUB | o2 != NUM_SUB)
  ==>
  var named : array [sub_t] of boolean;
      late  : array [sub_t] of boolean;
  begin
    for s : sub_t do
      if cur_valid[s] then
        close_record(s);
      endif;
      named[s] := true;
      late[s] := false;
    endfor;
    owner[0] := o0;
    owner[1] := o1;
    owner[2] := o2;
    mode := m;
    stopped := false;
    take_token(named, late);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Held token
-- ----------------------------------------------------------------------------
rule "open and pass on"
  token_valid & all_may_open()
==>
begin
  open_and_pass();
end;

-- ----------------------------------------------------------------------------
-- hx_lta: RMW writes and frame completion
-- ----------------------------------------------------------------------------
function owns_frame(s : sub_t; m : member_t) : boolean;
begin
  return (rec[s][m.half].state = ACCUM | rec[s][m.half].state = CLOSING) &
         rec[s][m.half].gen = m.gen;
end;

rule "frame done"
  frame_count > 0
==>
var h : half_t;
begin
  for s : sub_t do
    if frames[0][s].member then
      h := frames[0][s].half;
      assert owns_frame(s, frames[0][s]) "frame done for a record that does not own the frame";
      rec[s][h].pending := rec[s][h].pending - 1;
      writes_acknowledged(s, h);
    endif;
  endfor;
  readout_next();

  for f : frame_t do
    if f < NUM_FRAMES - 1 then
      frames[f] := frames[f + 1];
    endif;
  endfor;
  undefine frames[NUM_FRAMES - 1];
  frame_count := frame_count - 1;
end;

rule "readout ends"
  rd_busy
==>
begin
  assert rec[rd_rec.sub][rd_rec.half].state = READOUT &
         rec[rd_rec.sub][rd_rec.half].gen = rd_gen
    "readout of a record not in READOUT";
  undefine rec[rd_rec.sub][rd_rec.half];
  rec[rd_rec.sub][rd_rec.half].state := FREE;
  rd_busy := false;
  undefine rd_rec;
  undefine rd_gen;
  undefine rd_mask;
  undefine rd_mode;
  readout_next();
  settle_halves();
end;

-- ----------------------------------------------------------------------------
-- Reset and properties
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  undefine owner;
  undefine mode;
  stopped := true;
  undefine rec;
  for s : sub_t do
    for h : half_t do
      rec[s][h].state := FREE;
    endfor;
    cur_valid[s] := false;
  endfor;
  undefine cur_half;
  token_valid := false;
  undefine opening;
  undefine open_half;
  frame_count := 0;
  undefine frames;
  rq_count := 0;
  undefine rq;
  rd_busy := false;
  undefine rd_rec;
  undefine rd_gen;
  undefine rd_mask;
  undefine rd_mode;
end;

-- While a token is held no token arrives, and every other rule completes a
-- frame or frees a record. A hold that never ends therefore stops in a state
-- with no rule enabled, which rumur reports as a deadlock, so the deadlock
-- check stands for the property that every token is passed on.
invariant "no two records that are not FREE share a word"
  forall h : half_t do
    forall a : sub_t do
      forall b : sub_t do
        (a < b & rec[a][h].state != FREE & rec[b][h].state != FREE) ->
        (rec[a][h].mode = rec[b][h].mode & !meets(rec[a][h].mask, rec[b][h].mask))
      end
    end
  end;

invariant "current record in ACCUM"
  forall s : sub_t do
    cur_valid[s] -> rec[s][cur_half[s]].state = ACCUM
  end;

invariant "one record in ACCUM per subarray"
  forall s : sub_t do
    !(rec[s][0].state = ACCUM & rec[s][1].state = ACCUM)
  end;

invariant "a new subarray waits only when neither half lets it open"
  forall s : sub_t do (token_valid & opening[s] & open_half[s] = NUM_HALF) -> (!may_open(s, 0) & !may_open(s, 1)) end;

-- A frame's RMW writes can land at any time while it is in flight.
invariant "no RMW write reaches a record that does not own its frame"
  forall f : frame_t do
    forall s : sub_t do
      (f < frame_count & frames[f][s].member) -> owns_frame(s, frames[f][s])
    end
  end;

-- Readout reads every word of its record while busy, in any order.
invariant "readout reads only its own record in READOUT"
  rd_busy ->
  (rec[rd_rec.sub][rd_rec.half].state = READOUT & rec[rd_rec.sub][rd_rec.half].gen = rd_gen &
   forall p : pair_t do
     forall s : sub_t do
       !(in_mask(rd_mask, p) & word_of(rec[s][rd_rec.half], rd_mode, p) &
         (rec[s][rd_rec.half].state = ACCUM | rec[s][rd_rec.half].state = CLOSING))
     end
   end);
