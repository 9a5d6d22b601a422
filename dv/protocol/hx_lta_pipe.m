-- ============================================================================
-- hx_lta_pipe.m : hx_lta pipeline, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  NUM_ENG       : 2;
  NUM_FRAMES    : 3;
  BEATS         : 2;
  CB_SLOTS      : 2;
  IQ_DEPTH      : NUM_ENG * CB_SLOTS;
  TRK_ENTRIES   : 2;
  RDB_DEPTH     : BEATS;
  RDB_LIMIT     : RDB_DEPTH + TRK_ENTRIES * BEATS;
  W_DEPTH       : 2;
  FRAME_SETS    : 2;
  NUM_ADDR      : 3;
  READOUT_ADDR  : 2;
  VALUE_MOD     : 8;
  GARBAGE       : 7;
  MEM_READS     : TRK_ENTRIES;
  MEM_WBEATS    : TRK_ENTRIES * BEATS;

  -- memory events, at most one a cycle
  EV_NONE       : 0;
  EV_ARREADY    : 1;
  EV_R_RMW      : 2;
  EV_R_READOUT  : 3;
  EV_AWREADY    : 4;
  EV_WREADY     : 5;
  EV_B          : 6;
  EV_RD_REQUEST : 7;
  NUM_EVENTS    : 8;

type
  eng_t       : 0..NUM_ENG - 1;
  slot_t      : 0..CB_SLOTS - 1;
  slot_cnt_t  : 0..CB_SLOTS;
  beat_t      : 0..BEATS - 1;
  frame_t     : 0..NUM_FRAMES - 1;
  frame_cnt_t : 0..NUM_FRAMES;
  set_t       : 0..FRAME_SETS - 1;
  addr_t      : 0..NUM_ADDR - 1;
  value_t     : 0..VALUE_MOD - 1;
  id_t        : 0..1;
  iq_idx_t    : 0..IQ_DEPTH - 1;
  iq_cnt_t    : 0..IQ_DEPTH;
  trk_idx_t   : 0..TRK_ENTRIES - 1;
  trk_cnt_t   : 0..TRK_ENTRIES;
  rdb_idx_t   : 0..RDB_DEPTH - 1;
  rdb_cnt_t   : 0..RDB_DEPTH;
  rdb_res_t   : 0..RDB_LIMIT;
  wf_idx_t    : 0..W_DEPTH - 1;
  wf_cnt_t    : 0..W_DEPTH;
  out_cnt_t   : 0..NUM_ENG * CB_SLOTS;
  eng_cnt_t   : 0..NUM_ENG;
  event_t     : 0..NUM_EVENTS - 1;
  mr_idx_t    : 0..MEM_READS - 1;
  mr_cnt_t    : 0..MEM_READS;
  mw_idx_t    : 0..MEM_WBEATS - 1;
  mw_cnt_t    : 0..MEM_WBEATS;
  burst_t     : array [beat_t] of value_t;

  desc_t : record
    engine    : eng_t;
    slot      : slot_t;
    addr      : addr_t;
    first     : boolean;
    frame     : frame_t;
    frame_end : boolean;
  end;

  entry_t : record
    valid   : boolean;
    written : boolean;
    desc    : desc_t;
  end;

  stage_t : record
    valid   : boolean;
    first   : boolean;
    last    : boolean;
    contrib : value_t;
    old     : value_t;
  end;

  wbeat_t : record
    data : value_t;
    last : boolean;
  end;

  lta_t : record
    -- packers and contribution buffer
    pos_frame    : array [eng_t] of frame_cnt_t;
    ready        : array [eng_t] of boolean;
    pos_beat     : array [eng_t] of beat_t;
    pk_open      : array [eng_t] of boolean;
    pk_slot      : array [eng_t] of slot_t;
    in_valid     : array [eng_t] of boolean;
    in_slot      : array [eng_t] of slot_t;
    in_beat      : array [eng_t] of beat_t;
    in_frame     : array [eng_t] of frame_t;
    in_data      : array [eng_t] of value_t;
    cb           : array [eng_t] of array [slot_t] of burst_t;
    cb_tail      : array [eng_t] of slot_t;
    cb_head      : array [eng_t] of slot_t;
    cb_count     : array [eng_t] of slot_cnt_t;
    cmp_valid    : array [eng_t] of boolean;
    cmp_desc     : array [eng_t] of desc_t;
    cmp_last     : eng_t;

    -- frame counters
    out_cnt      : array [set_t] of out_cnt_t;
    end_cnt      : array [set_t] of eng_cnt_t;
    done_frame   : frame_cnt_t;

    -- issue queue and compare stage
    iq_count     : iq_cnt_t;
    iq           : array [iq_idx_t] of desc_t;
    cand_valid   : boolean;
    cand_checked : boolean;
    cand_hit     : boolean;
    cand         : desc_t;

    -- tracker
    trk          : array [trk_idx_t] of entry_t;
    trk_head     : trk_idx_t;
    trk_wr       : trk_idx_t;
    trk_tail     : trk_idx_t;
    trk_count    : trk_cnt_t;
    trk_waiting  : trk_cnt_t;

    -- read address
    rmw_ar_valid : boolean;
    rmw_ar_addr  : addr_t;
    ar_valid     : boolean;
    ar_id        : id_t;
    ar_addr      : addr_t;
    ar_last      : id_t;
    rd_req       : boolean;

    -- read data
    r_valid      : boolean;
    r_id         : id_t;
    r_data       : value_t;
    r_last       : boolean;
    rdb          : array [rdb_idx_t] of value_t;
    rdb_wr       : rdb_idx_t;
    rdb_rd       : rdb_idx_t;
    rdb_filled   : rdb_cnt_t;
    rdb_reserved : rdb_res_t;

    -- add path and write
    add_busy     : boolean;
    add_beat     : beat_t;
    add_desc     : desc_t;
    ram          : stage_t;
    l1           : stage_t;
    wf_count     : wf_cnt_t;
    wf           : array [wf_idx_t] of wbeat_t;
    aw_valid     : boolean;
    aw_addr      : addr_t;
    b_valid      : boolean;
  end;

  memory_t : record
    mem        : array [addr_t] of burst_t;
    rq_count   : mr_cnt_t;
    rq         : array [mr_idx_t] of burst_t;
    rq_beat    : beat_t;
    ro_valid   : boolean;
    ro         : burst_t;
    ro_beat    : beat_t;
    aw_count   : mr_cnt_t;
    awq        : array [mr_idx_t] of addr_t;
    wb_count   : mw_cnt_t;
    wb         : array [mw_idx_t] of wbeat_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  u          : lta_t;
  m          : memory_t;
  swap       : boolean;
  rd_sent    : boolean;
  rd_beat    : beat_t;
  rd_done    : boolean;
  progress   : boolean;
  acked      : array [frame_t] of eng_cnt_t;

-- ----------------------------------------------------------------------------
-- Stream and expected values
-- ----------------------------------------------------------------------------
function unit_addr(f : frame_t; e : eng_t) : addr_t;
begin
  if f > 0 & swap then
    return NUM_ENG - 1 - e;
  endif;
  return e;
end;

function contribution(f : frame_t; e : eng_t; j : beat_t) : value_t;
begin
  return (1 + 3 * f + 2 * e + j) % VALUE_MOD;
end;

function expected(a : addr_t; f : frame_t; j : beat_t) : value_t;
var sum : 0..VALUE_MOD * NUM_FRAMES * NUM_ENG;
begin
  sum := 0;
  for g : frame_t do
    for e : eng_t do
      if g <= f & unit_addr(g, e) = a then
        sum := sum + contribution(g, e, j);
      endif;
    endfor;
  endfor;
  return sum % VALUE_MOD;
end;

function readout_value(j : beat_t) : value_t;
begin
  return 5 + j;
end;

function frame_set(f : frame_t) : set_t;
begin
  return f % FRAME_SETS;
end;

function idle() : boolean;
begin
  return u.iq_count = 0 & !u.cand_valid & u.trk_count = 0 & !u.ar_valid & !u.rmw_ar_valid &
         !u.r_valid & !u.add_busy & !u.ram.valid & !u.l1.valid & u.wf_count = 0 & !u.aw_valid &
         !u.b_valid & m.rq_count = 0 & !m.ro_valid &
         (forall e : eng_t do !u.in_valid[e] & !u.cmp_valid[e] & u.cb_count[e] = 0 end);
end;

function tracker_hit(a : addr_t) : boolean;
begin
  for t : trk_idx_t do
    if u.trk[t].valid & u.trk[t].desc.addr = a then
      return true;
    endif;
  endfor;
  return false;
end;

function valid_entries() : trk_cnt_t;
var count : trk_cnt_t;
begin
  count := 0;
  for t : trk_idx_t do
    if u.trk[t].valid then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function all_done() : boolean;
begin
  return u.done_frame = NUM_FRAMES & rd_done & idle();
end;

-- ----------------------------------------------------------------------------
-- One clock cycle: every register is computed from the values before the edge
-- ----------------------------------------------------------------------------
procedure cycle(drain : array [eng_t] of boolean; ev : event_t);
var n        : lta_t;
    nm       : memory_t;
    slowest  : frame_cnt_t;
    d        : desc_t;
    g        : eng_t;
    found    : boolean;
    issue    : boolean;
    pop_iq   : boolean;
    pushed   : boolean;
    push     : desc_t;
    s        : set_t;
    credit   : 0..W_DEPTH;
    e2       : eng_t;
    wbeat    : wbeat_t;
    grant_rd : boolean;
    grant    : boolean;
    retire   : boolean;
    head     : entry_t;
    b        : burst_t;
    start    : boolean;
    entry    : entry_t;
    sum      : value_t;
begin
  n := u;
  nm := m;

  -- drain acceptance
  for e : eng_t do
    if drain[e] & u.ready[e] & u.pos_frame[e] < NUM_FRAMES then
      n.in_valid[e] := true;
      n.in_beat[e] := u.pos_beat[e];
      n.in_frame[e] := u.pos_frame[e];
      n.in_data[e] := contribution(u.pos_frame[e], e, u.pos_beat[e]);
      if u.pos_beat[e] = 0 then
        assert u.cb_count[e] < CB_SLOTS "burst started with no free slot";
        n.in_slot[e] := u.cb_tail[e];
        n.pk_slot[e] := u.cb_tail[e];
        n.pk_open[e] := true;
        n.cb_tail[e] := (u.cb_tail[e] + 1) % CB_SLOTS;
        n.cb_count[e] := n.cb_count[e] + 1;
      else
        n.in_slot[e] := u.pk_slot[e];
      endif;
      if u.pos_beat[e] = BEATS - 1 then
        n.pk_open[e] := false;
        undefine n.pk_slot[e];
        n.pos_beat[e] := 0;
        n.pos_frame[e] := u.pos_frame[e] + 1;
      else
        n.pos_beat[e] := u.pos_beat[e] + 1;
      endif;
    else
      n.in_valid[e] := false;
      undefine n.in_slot[e];
      undefine n.in_beat[e];
      undefine n.in_frame[e];
      undefine n.in_data[e];
    endif;
  endfor;

  -- ready register: open burst, or a free slot and the frame barrier and
  -- window after the edge, with the slot count and done frame before it
  slowest := n.pos_frame[0];
  for e : eng_t do
    if n.pos_frame[e] < slowest then
      slowest := n.pos_frame[e];
    endif;
  endfor;
  for e : eng_t do
    n.ready[e] := n.pk_open[e] |
                  (u.cb_count[e] < CB_SLOTS & n.pos_frame[e] < NUM_FRAMES &
                   n.pos_frame[e] <= slowest &
                   n.pos_frame[e] < u.done_frame + FRAME_SETS);
  endfor;

  -- completion arbiter, one push into the issue queue a cycle
  found := false;
  g := u.cmp_last;
  for k : eng_t do
    e2 := (u.cmp_last + 1 + k) % NUM_ENG;
    if !found & u.cmp_valid[e2] then
      found := true;
      g := e2;
    endif;
  endfor;
  pushed := false;
  if found then
    pushed := true;
    push := u.cmp_desc[g];
    n.cmp_valid[g] := false;
    undefine n.cmp_desc[g];
    n.cmp_last := g;
  endif;

  -- contribution buffer write and burst completion
  for e : eng_t do
    if u.in_valid[e] then
      assert u.cb_count[e] > 0 "contribution written to a free slot";
      n.cb[e][u.in_slot[e]][u.in_beat[e]] := u.in_data[e];
      if u.in_beat[e] = BEATS - 1 then
        assert !n.cmp_valid[e] "burst completed over a pending completion";
        d.engine := e;
        d.slot := u.in_slot[e];
        d.addr := unit_addr(u.in_frame[e], e);
        d.first := u.in_frame[e] = 0;
        d.frame := u.in_frame[e];
        d.frame_end := true;
        n.cmp_valid[e] := true;
        n.cmp_desc[e] := d;
      endif;
    endif;
  endfor;

  -- compare stage and issue
  issue := u.cand_valid & u.cand_checked & !u.cand_hit & u.trk_count < TRK_ENTRIES &
           (u.cand.first | (u.rdb_reserved + BEATS <= RDB_DEPTH & !u.rmw_ar_valid));
  if issue then
    n.trk[u.trk_tail].valid := true;
    n.trk[u.trk_tail].written := false;
    n.trk[u.trk_tail].desc := u.cand;
    n.trk_tail := (u.trk_tail + 1) % TRK_ENTRIES;
    n.trk_count := n.trk_count + 1;
    n.trk_waiting := n.trk_waiting + 1;
    if !u.cand.first then
      n.rmw_ar_valid := true;
      n.rmw_ar_addr := u.cand.addr;
      n.rdb_reserved := n.rdb_reserved + BEATS;
    endif;
  endif;

  pop_iq := false;
  if !u.cand_valid | issue then
    if u.iq_count > 0 then
      pop_iq := true;
      n.cand := u.iq[0];
      n.cand_valid := true;
      n.cand_checked := false;
      undefine n.cand_hit;
    else
      n.cand_valid := false;
      n.cand_checked := false;
      undefine n.cand_hit;
      undefine n.cand;
    endif;
  else
    n.cand_checked := true;
    n.cand_hit := tracker_hit(u.cand.addr);
  endif;

  -- issue queue update
  if pop_iq then
    for i : iq_idx_t do
      if i + 1 < u.iq_count then
        n.iq[i] := u.iq[i + 1];
      else
        undefine n.iq[i];
      endif;
    endfor;
    n.iq_count := u.iq_count - 1;
  endif;
  if pushed then
    assert n.iq_count < IQ_DEPTH "issue queue overflow";
    assert push.frame < u.done_frame + FRAME_SETS "frame counter set still in use";
    n.iq[n.iq_count] := push;
    n.iq_count := n.iq_count + 1;
    s := frame_set(push.frame);
    n.out_cnt[s] := n.out_cnt[s] + 1;
    if push.frame_end then
      n.end_cnt[s] := n.end_cnt[s] + 1;
    endif;
  endif;

  -- read address channel, round robin between RMW and readout
  if ev = EV_ARREADY & u.ar_valid then
    if u.ar_id = 0 then
      assert nm.rq_count < MEM_READS "memory read queue overflow";
      nm.rq[nm.rq_count] := m.mem[u.ar_addr];
      nm.rq_count := nm.rq_count + 1;
    else
      assert !m.ro_valid "second readout read outstanding";
      nm.ro_valid := true;
      nm.ro := m.mem[u.ar_addr];
      nm.ro_beat := 0;
    endif;
  endif;
  if !u.ar_valid | ev = EV_ARREADY then
    grant := u.rmw_ar_valid | u.rd_req;
    grant_rd := u.rd_req & (!u.rmw_ar_valid | u.ar_last = 0);
    if grant then
      n.ar_valid := true;
      if grant_rd then
        n.ar_id := 1;
        n.ar_addr := READOUT_ADDR;
        n.ar_last := 1;
        n.rd_req := false;
      else
        n.ar_id := 0;
        n.ar_addr := u.rmw_ar_addr;
        n.ar_last := 0;
        n.rmw_ar_valid := false;
        undefine n.rmw_ar_addr;
      endif;
    else
      n.ar_valid := false;
      undefine n.ar_id;
      undefine n.ar_addr;
    endif;
  endif;

  -- read data, routed by ID
  if ev = EV_R_RMW & m.rq_count > 0 then
    n.r_valid := true;
    n.r_id := 0;
    n.r_data := m.rq[0][m.rq_beat];
    n.r_last := m.rq_beat = BEATS - 1;
    if m.rq_beat = BEATS - 1 then
      for i : mr_idx_t do
        if i + 1 < m.rq_count then
          nm.rq[i] := m.rq[i + 1];
        else
          undefine nm.rq[i];
        endif;
      endfor;
      nm.rq_count := m.rq_count - 1;
      nm.rq_beat := 0;
    else
      nm.rq_beat := m.rq_beat + 1;
    endif;
  elsif ev = EV_R_READOUT & m.ro_valid then
    n.r_valid := true;
    n.r_id := 1;
    n.r_data := m.ro[m.ro_beat];
    n.r_last := m.ro_beat = BEATS - 1;
    if m.ro_beat = BEATS - 1 then
      nm.ro_valid := false;
      undefine nm.ro;
      nm.ro_beat := 0;
    else
      nm.ro_beat := m.ro_beat + 1;
    endif;
  else
    n.r_valid := false;
    undefine n.r_id;
    undefine n.r_data;
    undefine n.r_last;
  endif;

  if u.r_valid then
    if u.r_id = 0 then
      assert u.rdb_filled < u.rdb_reserved "RMW read data with no RMW read outstanding";
      assert u.rdb_filled < RDB_DEPTH "read data buffer overflow";
      n.rdb[u.rdb_wr] := u.r_data;
      n.rdb_wr := (u.rdb_wr + 1) % RDB_DEPTH;
      n.rdb_filled := n.rdb_filled + 1;
    else
      assert rd_sent & !rd_done "readout data with no readout read";
      assert u.r_data = readout_value(rd_beat) "readout data wrong";
      assert u.r_last = (rd_beat = BEATS - 1) "readout last misplaced";
      if rd_beat = BEATS - 1 then
        rd_done := true;
      else
        rd_beat := rd_beat + 1;
      endif;
    endif;
  endif;

  -- add path, select stage
  credit := W_DEPTH - u.wf_count - (u.ram.valid ? 1 : 0) - (u.l1.valid ? 1 : 0);
  if u.add_busy & credit > 0 then
    d := u.add_desc;
    n.ram.valid := true;
    n.ram.first := d.first;
    n.ram.last := u.add_beat = BEATS - 1;
    n.ram.contrib := u.cb[d.engine][d.slot][u.add_beat];
    if d.first then
      undefine n.ram.old;
    else
      assert u.rdb_filled > 0 "add path read an empty read data buffer";
      n.ram.old := u.rdb[u.rdb_rd];
      undefine n.rdb[u.rdb_rd];
      n.rdb_rd := (u.rdb_rd + 1) % RDB_DEPTH;
      n.rdb_filled := n.rdb_filled - 1;
      n.rdb_reserved := n.rdb_reserved - 1;
    endif;
    if u.add_beat = BEATS - 1 then
      assert d.slot = u.cb_head[d.engine] "contribution slot freed out of order";
      undefine n.cb[d.engine][d.slot];
      n.cb_head[d.engine] := (u.cb_head[d.engine] + 1) % CB_SLOTS;
      n.cb_count[d.engine] := n.cb_count[d.engine] - 1;
      n.add_busy := false;
      undefine n.add_desc;
      n.add_beat := 0;
    else
      n.add_beat := u.add_beat + 1;
    endif;
  else
    n.ram.valid := false;
    undefine n.ram.first;
    undefine n.ram.last;
    undefine n.ram.contrib;
    undefine n.ram.old;
  endif;

  -- add path, burst start and write address
  start := false;
  if !u.add_busy & u.trk_waiting > 0 & !u.aw_valid then
    entry := u.trk[u.trk_wr];
    assert entry.valid & !entry.written "add path reached a free tracker entry";
    if entry.desc.first | u.rdb_filled >= BEATS then
      start := true;
      n.add_busy := true;
      n.add_beat := 0;
      n.add_desc := entry.desc;
      n.trk[u.trk_wr].written := true;
      n.trk_wr := (u.trk_wr + 1) % TRK_ENTRIES;
      n.trk_waiting := n.trk_waiting - 1;
      n.aw_valid := true;
      n.aw_addr := entry.desc.addr;
    endif;
  endif;

  -- macro output and saturating add stages
  n.l1 := u.ram;
  if u.l1.valid then
    if u.l1.first then
      sum := u.l1.contrib;
    else
      sum := (u.l1.old + u.l1.contrib) % VALUE_MOD;
    endif;
  endif;

  -- write data FIFO and write channels
  if ev = EV_WREADY & u.wf_count > 0 then
    assert nm.wb_count < MEM_WBEATS "memory write buffer overflow";
    nm.wb[nm.wb_count] := u.wf[0];
    nm.wb_count := nm.wb_count + 1;
    for i : wf_idx_t do
      if i + 1 < u.wf_count then
        n.wf[i] := u.wf[i + 1];
      else
        undefine n.wf[i];
      endif;
    endfor;
    n.wf_count := u.wf_count - 1;
  endif;
  if u.l1.valid then
    assert n.wf_count < W_DEPTH "write data FIFO overflow";
    wbeat.data := sum;
    wbeat.last := u.l1.last;
    n.wf[n.wf_count] := wbeat;
    n.wf_count := n.wf_count + 1;
  endif;

  if ev = EV_AWREADY & u.aw_valid then
    assert nm.aw_count < MEM_READS "memory write address queue overflow";
    nm.awq[nm.aw_count] := u.aw_addr;
    nm.aw_count := nm.aw_count + 1;
    if !start then
      n.aw_valid := false;
      undefine n.aw_addr;
    endif;
  endif;

  -- write response: the memory applies a write when it answers it
  if ev = EV_B & m.aw_count > 0 & m.wb_count >= BEATS then
    for j : beat_t do
      assert m.wb[j].last = (j = BEATS - 1) "write burst length wrong";
      b[j] := m.wb[j].data;
    endfor;
    nm.mem[m.awq[0]] := b;
    for i : mr_idx_t do
      if i + 1 < m.aw_count then
        nm.awq[i] := m.awq[i + 1];
      else
        undefine nm.awq[i];
      endif;
    endfor;
    nm.aw_count := m.aw_count - 1;
    for i : mw_idx_t do
      if i + BEATS < m.wb_count then
        nm.wb[i] := m.wb[i + BEATS];
      else
        undefine nm.wb[i];
      endif;
    endfor;
    nm.wb_count := m.wb_count - BEATS;
    n.b_valid := true;
  else
    n.b_valid := false;
  endif;

  if u.b_valid then
    head := u.trk[u.trk_head];
    assert u.trk_count > 0 & head.valid & head.written "write response with no write outstanding";
    for j : beat_t do
      assert m.mem[head.desc.addr][j] = expected(head.desc.addr, head.desc.frame, j)
        "update lost or counted twice";
    endfor;
    undefine n.trk[u.trk_head];
    n.trk[u.trk_head].valid := false;
    n.trk[u.trk_head].written := false;
    n.trk_head := (u.trk_head + 1) % TRK_ENTRIES;
    n.trk_count := n.trk_count - 1;
    s := frame_set(head.desc.frame);
    n.out_cnt[s] := n.out_cnt[s] - 1;
    acked[head.desc.frame] := acked[head.desc.frame] + 1;
  endif;

  -- frame completion, in frame order
  if u.done_frame < NUM_FRAMES then
    s := frame_set(u.done_frame);
    if u.end_cnt[s] = NUM_ENG & u.out_cnt[s] = 0 then
      assert acked[u.done_frame] = NUM_ENG "frame_done before every write of the frame was acknowledged";
      n.end_cnt[s] := 0;
      n.done_frame := u.done_frame + 1;
    endif;
  endif;

  progress := n.done_frame != u.done_frame;
  u := n;
  m := nm;
end;

-- ----------------------------------------------------------------------------
-- Environment: drain valids and one memory event a cycle
-- ----------------------------------------------------------------------------
ruleset d0 : boolean; d1 : boolean; ev : event_t do
  rule "cycle"
    !all_done() &
    (ev != EV_ARREADY | u.ar_valid) &
    (ev != EV_R_RMW | m.rq_count > 0) &
    (ev != EV_R_READOUT | m.ro_valid) &
    (ev != EV_AWREADY | u.aw_valid) &
    (ev != EV_WREADY | u.wf_count > 0) &
    (ev != EV_B | (m.aw_count > 0 & m.wb_count >= BEATS)) &
    (ev != EV_RD_REQUEST | !rd_sent)
  ==>
  var drain : array [eng_t] of boolean;
  begin
    drain[0] := d0;
    drain[1] := d1;
    if ev = EV_RD_REQUEST then
      rd_sent := true;
      u.rd_req := true;
    endif;
    cycle(drain, ev);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Start and properties
-- ----------------------------------------------------------------------------
procedure initialize();
begin
  undefine u;
  undefine m;
  for e : eng_t do
    u.pos_frame[e] := 0;
    u.pos_beat[e] := 0;
    u.ready[e] := true;
    u.pk_open[e] := false;
    u.in_valid[e] := false;
    u.cb_tail[e] := 0;
    u.cb_head[e] := 0;
    u.cb_count[e] := 0;
    u.cmp_valid[e] := false;
  endfor;
  u.cmp_last := NUM_ENG - 1;
  for s : set_t do
    u.out_cnt[s] := 0;
    u.end_cnt[s] := 0;
  endfor;
  u.done_frame := 0;
  u.iq_count := 0;
  u.cand_valid := false;
  u.cand_checked := false;
  for t : trk_idx_t do
    u.trk[t].valid := false;
    u.trk[t].written := false;
  endfor;
  u.trk_head := 0;
  u.trk_wr := 0;
  u.trk_tail := 0;
  u.trk_count := 0;
  u.trk_waiting := 0;
  u.rmw_ar_valid := false;
  u.ar_valid := false;
  u.ar_last := 1;
  u.rd_req := false;
  u.r_valid := false;
  u.rdb_wr := 0;
  u.rdb_rd := 0;
  u.rdb_filled := 0;
  u.rdb_reserved := 0;
  u.add_busy := false;
  u.add_beat := 0;
  u.ram.valid := false;
  u.l1.valid := false;
  u.wf_count := 0;
  u.aw_valid := false;
  u.b_valid := false;

  for a : addr_t do
    for j : beat_t do
      if a = READOUT_ADDR then
        m.mem[a][j] := readout_value(j);
      else
        m.mem[a][j] := GARBAGE;
      endif;
    endfor;
  endfor;
  m.rq_count := 0;
  m.rq_beat := 0;
  m.ro_valid := false;
  m.ro_beat := 0;
  m.aw_count := 0;
  m.wb_count := 0;

  rd_sent := false;
  rd_beat := 0;
  rd_done := false;
  progress := false;
  for f : frame_t do
    acked[f] := 0;
  endfor;
end;

ruleset sw : boolean do
  startstate "reset"
    initialize();
    swap := sw;
  end;
endruleset;

-- A finished run starts over, so that only a state with no way forward is a deadlock.
rule "restart"
  all_done()
==>
var sw : boolean;
begin
  sw := swap;
  initialize();
  swap := sw;
  progress := true;
end;

invariant "one tracker entry per address"
  forall i : trk_idx_t do
    forall j : trk_idx_t do
      (i != j & u.trk[i].valid & u.trk[j].valid) -> u.trk[i].desc.addr != u.trk[j].desc.addr
    end
  end;

invariant "no read of an address with a write outstanding"
  u.ar_valid & u.ar_id = 0 ->
    forall t : trk_idx_t do
      !(u.trk[t].valid & u.trk[t].written & u.trk[t].desc.addr = u.ar_addr)
    end;

invariant "tracker count matches valid entries"
  u.trk_count = valid_entries();

-- Frames complete in order and a run restarts only when every frame is done
-- and the readout has returned, so reaching progress from every state means
-- reaching the finished state from every state. The nearer target keeps the
-- liveness check within the time limit.
liveness "a frame completes or a finished run restarts"
  progress;

invariant "memory holds the exact sums when done"
  all_done() ->
    forall a : addr_t do
      forall j : beat_t do
        a = READOUT_ADDR | m.mem[a][j] = expected(a, NUM_FRAMES - 1, j)
      end
    end;
