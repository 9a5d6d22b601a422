// ============================================================================
// hx_ftbuf_checker.sv : frame buffer slot ownership rules
// ============================================================================
`include "hx_defs.vh"

module hx_ftbuf_checker #(
    parameter NUM_SLOTS = `HX_NUM_SLOTS,
    parameter INDEX_W   = `HX_WALSH_INDEX_W * `HX_BUILD_NUM_ANT
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  fill_start,
    input logic [                `HX_SLOT_W-1:0] fill_start_slot,
    input logic                                  fill_start_pair,
    input logic [                `HX_SLOT_W-1:0] fill_start_slot2,
    input logic                                  fill_done,
    input logic [                `HX_SLOT_W-1:0] fill_done_slot,
    input logic                                  fill_done_pair,
    input logic [                `HX_SLOT_W-1:0] fill_done_slot2,
    input logic                                  acquire,
    input logic [                `HX_SLOT_W-1:0] acquire_slot,
    input logic                                  acquire_pair,
    input logic [                `HX_SLOT_W-1:0] acquire_slot2,
    input logic                                  release_valid,
    input logic [                `HX_SLOT_W-1:0] release_slot,
    input logic                                  release_pair,
    input logic [                `HX_SLOT_W-1:0] release_slot2,
    input logic                                  wr_valid,
    input logic [                `HX_SLOT_W-1:0] wr_slot,
    input logic                                  rd_valid,
    input logic [                `HX_SLOT_W-1:0] rd_slot,
    input logic                                  rd_data_valid,
    input logic [                 NUM_SLOTS-1:0] slot_write,
    input logic [                 NUM_SLOTS-1:0] slot_read,
    input logic [NUM_SLOTS*`HX_SLOT_STATE_W-1:0] slot_state,
    input logic [      NUM_SLOTS*`HX_SLOT_W-1:0] queue,
    input logic [                  `HX_SLOT_W:0] queue_count,
    input logic [                 NUM_SLOTS-1:0] design_paired,
    input logic [      NUM_SLOTS*`HX_SLOT_W-1:0] design_partner,
    input logic                                  index_wr_valid,
    input logic [                `HX_SLOT_W-1:0] index_wr_slot,
    input logic                                  index_rd_valid,
    input logic [                `HX_SLOT_W-1:0] index_rd_slot,
    input logic [                 NUM_SLOTS-1:0] index_write,
    input logic [                 NUM_SLOTS-1:0] index_read,
    input logic [         NUM_SLOTS*INDEX_W-1:0] index_entries,
    input logic [                   INDEX_W-1:0] index_rd_data,
    input logic                                  access_error
);

  localparam SLOT_W = `HX_SLOT_W;
  localparam STATE_W = `HX_SLOT_STATE_W;
  localparam READ_LATENCY = `HX_FTBUF_RD_LATENCY;
  localparam [STATE_W-1:0] SLOT_FREE = `HX_SLOT_FREE;
  localparam [STATE_W-1:0] SLOT_FILL = `HX_SLOT_FILL;
  localparam [STATE_W-1:0] SLOT_READY = `HX_SLOT_READY;
  localparam [STATE_W-1:0] SLOT_COMPUTE = `HX_SLOT_COMPUTE;

  // --------------------------------------------------------------------------
  // Observed state
  // --------------------------------------------------------------------------
  logic [  STATE_W-1:0]             state              [NUM_SLOTS];
  logic [  STATE_W-1:0]             prev_state         [NUM_SLOTS];
  logic [   SLOT_W-1:0]             entry              [NUM_SLOTS];
  logic [NUM_SLOTS-1:0][SLOT_W-1:0] partner;
  logic [NUM_SLOTS-1:0]             paired;
  logic [   SLOT_W-1:0]             prev_head;
  logic [   SLOT_W-1:0]             prev_count;
  logic                             prev_valid;
  logic                             prev_start_good;
  logic [NUM_SLOTS-1:0]             prev_start_slots;
  logic                             prev_done_good;
  logic [NUM_SLOTS-1:0]             prev_done_slots;
  logic                             prev_acquire_good;
  logic [NUM_SLOTS-1:0]             prev_acquire_slots;
  logic                             prev_release_good;
  logic [NUM_SLOTS-1:0]             prev_release_slots;
  logic                             prev_bad_request;
  logic                             prev_release_bad;
  logic                             prev_acquire_bad;
  logic                             start_good;
  logic                             done_good;
  logic                             acquire_good;
  logic                             release_good;
  logic                             release_bad;
  logic                             acquire_bad;
  logic                             read_taken;
  logic                             queue_sound;
  logic                             bad_request;
  logic [NUM_SLOTS-1:0]             start_slots;
  logic [NUM_SLOTS-1:0]             done_slots;
  logic [NUM_SLOTS-1:0]             acquire_slots;
  logic [NUM_SLOTS-1:0]             release_slots;
  logic [NUM_SLOTS-1:0]             legal_step;
  logic [NUM_SLOTS-1:0]             caused_step;
  logic [NUM_SLOTS-1:0]             from_head;
  logic [NUM_SLOTS-1:0]             pair_together;
  logic [NUM_SLOTS-1:0]             pair_agrees;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      state[s] = slot_state[s*STATE_W+:STATE_W];
      entry[s] = queue[s*SLOT_W+:SLOT_W];
    end
  end

  // Requests against the wrong owner, judged on the state of their cycle
  function automatic logic slot_is(input logic [SLOT_W-1:0] slot, input logic [STATE_W-1:0] code);
    slot_is = (slot < NUM_SLOTS) && (state[slot] == code);
  endfunction

  // The request names exactly the slots of one frame in the given state
  function automatic logic frame_is(input logic [SLOT_W-1:0] slot, input logic pair,
                                    input logic [SLOT_W-1:0] slot2, input logic [STATE_W-1:0] code);
    frame_is = slot_is(slot, code) && (paired[slot] == pair) && (!pair || partner[slot] == slot2);
  endfunction

  function automatic logic [NUM_SLOTS-1:0] named(input logic [SLOT_W-1:0] slot, input logic pair,
                                                 input logic [SLOT_W-1:0] slot2);
    named = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      named[s] = (slot == s) || (pair && slot2 == s);
    end
  endfunction

  assign start_good = fill_start && slot_is(
      fill_start_slot, SLOT_FREE
  ) && (!fill_start_pair || (slot_is(
      fill_start_slot2, SLOT_FREE
  ) && fill_start_slot2 != fill_start_slot));
  assign done_good = fill_done && frame_is(
      fill_done_slot, fill_done_pair, fill_done_slot2, SLOT_FILL
  );
  assign acquire_good = acquire && queue_count != 0 && entry[0] == acquire_slot && frame_is(
      acquire_slot, acquire_pair, acquire_slot2, SLOT_READY
  );
  assign release_good = release_valid && frame_is(
      release_slot, release_pair, release_slot2, SLOT_COMPUTE
  );
  assign release_bad = release_valid && !release_good;
  assign acquire_bad = acquire && !acquire_good;
  assign bad_request = (fill_start && !start_good) || (fill_done && !done_good) ||
      acquire_bad || release_bad || (wr_valid && !slot_is(
      wr_slot, SLOT_FILL
  )) || (rd_valid && !slot_is(
      rd_slot, SLOT_COMPUTE
  )) || (index_wr_valid && !slot_is(
      index_wr_slot, SLOT_FILL
  )) || (index_rd_valid && !slot_is(
      index_rd_slot, SLOT_COMPUTE
  ));
  assign read_taken = |slot_read;
  assign start_slots = named(fill_start_slot, fill_start_pair, fill_start_slot2);
  assign done_slots = named(fill_done_slot, fill_done_pair, fill_done_slot2);
  assign acquire_slots = named(acquire_slot, acquire_pair, acquire_slot2);
  assign release_slots = named(release_slot, release_pair, release_slot2);

  // State is random until a reset has been seen at two edges, because the
  // first edge of the simulation may not reach the design
  logic reset_seen;
  logic reset_last;
  logic inactive;

  initial begin
    reset_seen = 1'b0;
    reset_last = 1'b0;
  end

  always @(posedge clk) begin
    reset_last <= rst;
    if (rst && reset_last) begin
      reset_seen <= 1'b1;
    end
  end

  assign inactive = rst || !reset_seen;

  // Own record of the pairs, taken from the accepted fill starts
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (rst) begin
        paired[s]  <= 1'b0;
        partner[s] <= SLOT_W'(s);
      end else if (start_good && fill_start_slot == s) begin
        paired[s]  <= fill_start_pair;
        partner[s] <= fill_start_pair ? fill_start_slot2 : fill_start_slot;
      end else if (start_good && fill_start_pair && fill_start_slot2 == s) begin
        paired[s]  <= 1'b1;
        partner[s] <= fill_start_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    prev_valid         <= !rst;
    prev_head          <= entry[0];
    prev_count         <= queue_count[SLOT_W-1:0];
    prev_start_good    <= start_good;
    prev_start_slots   <= start_slots;
    prev_done_good     <= done_good;
    prev_done_slots    <= done_slots;
    prev_acquire_good  <= acquire_good;
    prev_acquire_slots <= acquire_slots;
    prev_release_good  <= release_good;
    prev_release_slots <= release_slots;
    prev_bad_request   <= bad_request;
    prev_release_bad   <= release_bad;
    prev_acquire_bad   <= acquire_bad;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      prev_state[s] <= state[s];
    end
  end

  // Every step of a slot is a legal one, taken for its own frame request
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      legal_step[s] = (state[s] == prev_state[s]) ||
          (prev_state[s] == SLOT_FREE && state[s] == SLOT_FILL) ||
          (prev_state[s] == SLOT_FILL && state[s] == SLOT_READY) ||
          (prev_state[s] == SLOT_READY && state[s] == SLOT_COMPUTE) ||
          (prev_state[s] == SLOT_COMPUTE && state[s] == SLOT_FREE);
      caused_step[s] = (state[s] == prev_state[s]) ||
          (state[s] == SLOT_FILL && prev_start_good && prev_start_slots[s]) ||
          (state[s] == SLOT_READY && prev_done_good && prev_done_slots[s]) ||
          (state[s] == SLOT_COMPUTE && prev_acquire_good && prev_acquire_slots[s]) ||
          (state[s] == SLOT_FREE && prev_release_good && prev_release_slots[s]);
      from_head[s] = !(state[s] == SLOT_COMPUTE && prev_state[s] == SLOT_READY) ||
          (prev_acquire_good && prev_acquire_slots[s] && prev_count != 0 &&
           (prev_head == s || (paired[prev_head] && partner[prev_head] == s)));
    end
  end

  // Both slots of a pair in one state, and the design agreeing on the pairs
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      pair_together[s] = 1'b1;
      for (int p = 0; p < NUM_SLOTS; p++) begin
        if (state[s] != SLOT_FREE && paired[s] && partner[s] == p) begin
          pair_together[s] = (p != s) && paired[p] && (partner[p] == s) && (state[p] == state[s]);
        end
      end
      if (state[s] != SLOT_FREE && paired[s] && partner[s] >= NUM_SLOTS) begin
        pair_together[s] = 1'b0;
      end
      pair_agrees[s] = (state[s] == SLOT_FREE) ||
          (design_paired[s] == paired[s] &&
           (!paired[s] || design_partner[s*SLOT_W+:SLOT_W] == partner[s]));
    end
  end

  // The queue holds exactly the READY frames, each once by its first slot,
  // head first
  logic [NUM_SLOTS-1:0] queued;
  logic [NUM_SLOTS-1:0] partner_queued;

  always_comb begin
    queue_sound = (queue_count <= NUM_SLOTS);
    queued = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (s < queue_count) begin
        queue_sound = queue_sound && (entry[s] < NUM_SLOTS);
        for (int p = 0; p < NUM_SLOTS; p++) begin
          if (entry[s] == p) begin
            queued[p] = 1'b1;
          end
        end
        for (int u = 0; u < s; u++) begin
          queue_sound = queue_sound && (entry[u] != entry[s]);
        end
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      partner_queued[s] = 1'b0;
      for (int p = 0; p < NUM_SLOTS; p++) begin
        if (state[s] != SLOT_FREE && paired[s] && partner[s] == p && queued[p]) begin
          partner_queued[s] = 1'b1;
        end
      end
      queue_sound = queue_sound &&
          ((state[s] == SLOT_READY) == (queued[s] || partner_queued[s])) &&
          !(queued[s] && partner_queued[s]);
    end
  end

  // --------------------------------------------------------------------------
  // Walsh index table
  // --------------------------------------------------------------------------
  // An entry is settled while its slot is READY or COMPUTE, and a read
  // returns the entry of its own cycle HX_FTBUF_RD_LATENCY cycles later.
  logic [NUM_SLOTS*INDEX_W-1:0] prev_entries;
  logic [        NUM_SLOTS-1:0] entry_settled;
  logic [        NUM_SLOTS-1:0] index_owned;
  logic                         index_read_good;
  logic [          INDEX_W-1:0] index_read_entry;
  logic [     READ_LATENCY-1:0] index_read_pending;
  logic [          INDEX_W-1:0] index_read_expected[READ_LATENCY];
  logic                         index_data_good;

  assign index_read_good = index_rd_valid && slot_is(index_rd_slot, SLOT_COMPUTE);

  always_comb begin
    index_read_entry = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      entry_settled[s] = !(prev_valid && (prev_state[s] == SLOT_READY ||
          prev_state[s] == SLOT_COMPUTE)) ||
          index_entries[s*INDEX_W+:INDEX_W] == prev_entries[s*INDEX_W+:INDEX_W];
      index_owned[s] = (!index_write[s] || state[s] == SLOT_FILL) &&
          (!index_read[s] || state[s] == SLOT_COMPUTE);
      if (index_rd_slot == s) begin
        index_read_entry = index_entries[s*INDEX_W+:INDEX_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    prev_entries <= index_entries;
    if (rst) begin
      index_read_pending <= '0;
    end else begin
      index_read_pending <= {index_read_pending[READ_LATENCY-2:0], index_read_good};
    end
    index_read_expected[0] <= index_read_entry;
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      index_read_expected[stage] <= index_read_expected[stage-1];
    end
  end

  assign index_data_good = !index_read_pending[READ_LATENCY-1] ||
      index_rd_data == index_read_expected[READ_LATENCY-1];

`ifdef FORMAL

  // --------------------------------------------------------------------------
  // Properties for SymbiYosys, one expression each
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        assert (!slot_write[s] || state[s] == SLOT_FILL);
        assert (!slot_read[s] || state[s] == SLOT_COMPUTE);
      end
      f_index_owned : assert (&index_owned);
      f_index_settled : assert (&entry_settled);
      f_index_data : assert (index_data_good);
      f_queue_sound : assert (queue_sound);
      f_pair_together : assert (&pair_together);
      f_pair_agrees : assert (&pair_agrees);
      if (prev_valid) begin
        f_legal_step : assert (&legal_step);
        f_caused_step : assert (&caused_step);
        f_ready_in_order : assert (&from_head);
        f_error_flag : assert (access_error == prev_bad_request);
        f_no_double_release : assert (!prev_release_bad || access_error);
        f_acquire_ready : assert (!prev_acquire_bad || access_error);
      end
    end
  end

`else

  // --------------------------------------------------------------------------
  // Concurrent properties
  // --------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    a_write_in_fill :
    assert property (@(posedge clk) disable iff (inactive) slot_write[s] |-> state[s] == SLOT_FILL)
    else $error("write to slot %0d outside FILL", s);

    a_read_in_compute :
    assert property (@(posedge clk) disable iff (inactive) slot_read[s] |-> state[s] == SLOT_COMPUTE)
    else $error("read of slot %0d outside COMPUTE", s);

    a_legal_step :
    assert property (@(posedge clk) disable iff (inactive) prev_valid |-> legal_step[s])
    else $error("slot %0d took an illegal step", s);

    a_caused_step :
    assert property (@(posedge clk) disable iff (inactive) prev_valid |-> caused_step[s])
    else $error("slot %0d changed without its request", s);

    a_ready_in_order :
    assert property (@(posedge clk) disable iff (inactive) prev_valid |-> from_head[s])
    else $error("slot %0d entered COMPUTE out of order", s);
  end

  a_index_owned :
  assert property (@(posedge clk) disable iff (inactive) &index_owned)
  else $error("Walsh index entry accessed outside its owner's state");

  a_index_settled :
  assert property (@(posedge clk) disable iff (inactive) &entry_settled)
  else $error("Walsh index entry changed while its slot was READY or COMPUTE");

  a_index_data :
  assert property (@(posedge clk) disable iff (inactive) index_data_good)
  else $error("Walsh index read data differs from the entry at the read");

  a_pair_together :
  assert property (@(posedge clk) disable iff (inactive) &pair_together)
  else $error("slots of one frame in different states");

  a_pair_agrees :
  assert property (@(posedge clk) disable iff (inactive) &pair_agrees)
  else $error("slot pairs of the design disagree with the fill starts");

  a_no_double_release :
  assert property (@(posedge clk) disable iff (inactive) release_bad |=> access_error)
  else $error("release that is not one whole COMPUTE frame not flagged");

  a_acquire_ready :
  assert property (@(posedge clk) disable iff (inactive) acquire_bad |=> access_error)
  else $error("acquire of a slot that is not the READY head not flagged");

  a_queue_sound :
  assert property (@(posedge clk) disable iff (inactive) queue_sound)
  else $error("READY queue disagrees with the slot states");

  a_error_flag :
  assert property (@(posedge clk) disable iff (inactive) prev_valid |-> access_error == prev_bad_request)
  else $error("access_error disagrees with the requests");

  a_read_latency :
  assert property (@(posedge clk) disable iff (inactive) read_taken |-> ##READ_LATENCY rd_data_valid)
  else $error("read data not returned after HX_FTBUF_RD_LATENCY cycles");

  a_read_data_valid :
  assert property (@(posedge clk) disable iff (inactive) rd_data_valid |-> $past(
      read_taken, READ_LATENCY
  ))
  else $error("read data valid without a read");

  // Coverage of every slot step
  c_acquire :
  cover property (@(posedge clk) disable iff (inactive) acquire && !bad_request);
  c_release :
  cover property (@(posedge clk) disable iff (inactive) release_valid && !bad_request);
  c_release_pair :
  cover property (@(posedge clk) disable iff (inactive) release_good && release_pair);
  c_acquire_pair :
  cover property (@(posedge clk) disable iff (inactive) acquire_good && acquire_pair);
  c_refused :
  cover property (@(posedge clk) disable iff (inactive) bad_request);
  c_index_write :
  cover property (@(posedge clk) disable iff (inactive) |index_write);
  c_index_read :
  cover property (@(posedge clk) disable iff (inactive) |index_read);
  c_index_refused :
  cover property (@(posedge clk) disable iff (inactive)
      (index_wr_valid && !(|index_write)) || (index_rd_valid && !(|index_read)));

`endif

endmodule
