// ============================================================================
// hx_ftbuf_checker.sv : frame buffer slot ownership rules
// ============================================================================
`include "hx_defs.vh"

module hx_ftbuf_checker #(
    parameter NUM_SLOTS = `HX_NUM_SLOTS,
    parameter NUM_ANT   = `HX_BUILD_NUM_ANT,
    parameter MACROS    = (NUM_ANT > 32) ? 16 : 8,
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
    input logic                                  acquire_beam,
    input logic                                  release_valid,
    input logic [                `HX_SLOT_W-1:0] release_slot,
    input logic                                  release_pair,
    input logic [                `HX_SLOT_W-1:0] release_slot2,
    input logic                                  wr_valid,
    input logic [                `HX_SLOT_W-1:0] wr_slot,
    input logic                                  rd_valid,
    input logic [                `HX_SLOT_W-1:0] rd_slot,
    input logic [                 `HX_ANT_W-3:0] rd_quad,
    input logic [               `HX_CHUNK_W-1:0] rd_chunk,
    input logic                                  rd_data_valid,
    input logic [                 NUM_SLOTS-1:0] slot_write,
    input logic [                 NUM_SLOTS-1:0] slot_read,
    input logic [NUM_SLOTS*`HX_SLOT_STATE_W-1:0] slot_state,
    input logic [      NUM_SLOTS*`HX_SLOT_W-1:0] queue,
    input logic [                  `HX_SLOT_W:0] queue_count,
    input logic [                 NUM_SLOTS-1:0] design_paired,
    input logic [      NUM_SLOTS*`HX_SLOT_W-1:0] design_partner,
    input logic [                 NUM_SLOTS-1:0] design_released,
    input logic [                 NUM_SLOTS-1:0] slot_owed,
    input logic                                  index_wr_valid,
    input logic [                `HX_SLOT_W-1:0] index_wr_slot,
    input logic                                  index_rd_valid,
    input logic [                `HX_SLOT_W-1:0] index_rd_slot,
    input logic [                 NUM_SLOTS-1:0] index_write,
    input logic [                 NUM_SLOTS-1:0] index_read,
    input logic [         NUM_SLOTS*INDEX_W-1:0] index_entries,
    input logic [                   INDEX_W-1:0] index_rd_data,
    // Beam reader
    input logic [                           1:0] beam_rd_req,
    input logic [                `HX_SLOT_W-1:0] beam_rd_slot,
    input logic [                 `HX_ANT_W-1:0] beam_rd_ant0,
    input logic [                 `HX_ANT_W-1:0] beam_rd_ant1,
    input logic                                  beam_rd_prefer,
    input logic [                           1:0] beam_rd_grant,
    input logic                                  beam_rd_data_valid,
    input logic                                  beam_index_rd_valid,
    input logic [                `HX_SLOT_W-1:0] beam_index_rd_slot,
    input logic [                 NUM_SLOTS-1:0] beam_index_read,
    input logic [                   INDEX_W-1:0] beam_index_rd_data,
    input logic                                  beam_done_valid,
    input logic [                `HX_SLOT_W-1:0] beam_done_slot,
    input logic                                  beam_done_pair,
    input logic [                `HX_SLOT_W-1:0] beam_done_slot2,
    input logic [          NUM_SLOTS*MACROS-1:0] macro_read,
    input logic [          NUM_SLOTS*MACROS-1:0] macro_beam,
    input logic                                  access_error
);

  localparam SLOT_W = `HX_SLOT_W;
  localparam STATE_W = `HX_SLOT_STATE_W;
  localparam READ_LATENCY = `HX_FTBUF_RD_LATENCY;
  localparam HIGH_ANT = (NUM_ANT > 32) ? 1 : 0;
  localparam [STATE_W-1:0] SLOT_FREE = `HX_SLOT_FREE;
  localparam [STATE_W-1:0] SLOT_FILL = `HX_SLOT_FILL;
  localparam [STATE_W-1:0] SLOT_READY = `HX_SLOT_READY;
  localparam [STATE_W-1:0] SLOT_COMPUTE = `HX_SLOT_COMPUTE;

  // --------------------------------------------------------------------------
  // Observed state
  // --------------------------------------------------------------------------
  logic [  STATE_W-1:0]             state               [NUM_SLOTS];
  logic [  STATE_W-1:0]             prev_state          [NUM_SLOTS];
  logic [   SLOT_W-1:0]             entry               [NUM_SLOTS];
  logic [NUM_SLOTS-1:0][SLOT_W-1:0] partner;
  logic [NUM_SLOTS-1:0]             paired;
  logic [NUM_SLOTS-1:0]             owed;
  logic [NUM_SLOTS-1:0]             released;
  logic [   SLOT_W-1:0]             prev_head;
  logic [   SLOT_W-1:0]             prev_count;
  logic                             prev_valid;
  logic                             prev_start_good;
  logic [NUM_SLOTS-1:0]             prev_start_slots;
  logic                             prev_done_good;
  logic [NUM_SLOTS-1:0]             prev_done_slots;
  logic                             prev_acquire_good;
  logic [NUM_SLOTS-1:0]             prev_acquire_slots;
  logic [NUM_SLOTS-1:0]             prev_free_event;
  logic                             prev_bad_request;
  logic                             prev_release_bad;
  logic                             prev_acquire_bad;
  logic                             prev_beam_done_bad;
  logic                             start_good;
  logic                             done_good;
  logic                             acquire_good;
  logic                             release_good;
  logic                             beam_done_good;
  logic                             release_bad;
  logic                             acquire_bad;
  logic                             beam_done_bad;
  logic                             read_taken;
  logic                             queue_sound;
  logic                             bad_request;
  logic [NUM_SLOTS-1:0]             start_slots;
  logic [NUM_SLOTS-1:0]             done_slots;
  logic [NUM_SLOTS-1:0]             acquire_slots;
  logic [NUM_SLOTS-1:0]             release_slots;
  logic [NUM_SLOTS-1:0]             beam_done_slots;
  logic [NUM_SLOTS-1:0]             release_hit;
  logic [NUM_SLOTS-1:0]             beam_done_hit;
  logic [NUM_SLOTS-1:0]             free_event;
  logic [NUM_SLOTS-1:0]             legal_step;
  logic [NUM_SLOTS-1:0]             caused_step;
  logic [NUM_SLOTS-1:0]             freed_when_due;
  logic [NUM_SLOTS-1:0]             from_head;
  logic [NUM_SLOTS-1:0]             pair_together;
  logic [NUM_SLOTS-1:0]             pair_agrees;
  logic [NUM_SLOTS-1:0]             owed_held;
  logic [NUM_SLOTS-1:0]             owed_sound;
  logic [NUM_SLOTS-1:0]             owed_agrees;
  logic [NUM_SLOTS-1:0]             read_before_release;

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

  // Compute owns a COMPUTE slot until its release, hx_beam while it is owed
  function automatic logic compute_owns(input logic [SLOT_W-1:0] slot);
    compute_owns = slot_is(slot, SLOT_COMPUTE) && !released[slot];
  endfunction

  function automatic logic beam_owns(input logic [SLOT_W-1:0] slot);
    beam_owns = slot_is(slot, SLOT_COMPUTE) && owed[slot];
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
  ) && compute_owns(
      release_slot
  );
  assign beam_done_good = beam_done_valid && frame_is(
      beam_done_slot, beam_done_pair, beam_done_slot2, SLOT_COMPUTE
  ) && beam_owns(
      beam_done_slot
  );
  assign release_bad = release_valid && !release_good;
  assign acquire_bad = acquire && !acquire_good;
  assign beam_done_bad = beam_done_valid && !beam_done_good;
  assign bad_request = (fill_start && !start_good) || (fill_done && !done_good) ||
      acquire_bad || release_bad || beam_done_bad || (wr_valid && !slot_is(
      wr_slot, SLOT_FILL
  )) || (rd_valid && !compute_owns(
      rd_slot
  )) || (index_wr_valid && !slot_is(
      index_wr_slot, SLOT_FILL
  )) || (index_rd_valid && !compute_owns(
      index_rd_slot
  )) || (beam_rd_req != 2'b00 && !beam_owns(
      beam_rd_slot
  )) || (beam_index_rd_valid && !beam_owns(
      beam_index_rd_slot
  ));
  assign read_taken = |slot_read;
  assign start_slots = named(fill_start_slot, fill_start_pair, fill_start_slot2);
  assign done_slots = named(fill_done_slot, fill_done_pair, fill_done_slot2);
  assign acquire_slots = named(acquire_slot, acquire_pair, acquire_slot2);
  assign release_slots = named(release_slot, release_pair, release_slot2);
  assign beam_done_slots = named(beam_done_slot, beam_done_pair, beam_done_slot2);
  assign release_hit = {NUM_SLOTS{release_good}} & release_slots;
  assign beam_done_hit = {NUM_SLOTS{beam_done_good}} & beam_done_slots;

  // A slot goes FREE after the later of the two releases, or after compute's
  // release alone when it is not owed
  assign free_event = (release_hit | beam_done_hit) & (released | release_hit) &
      (~owed | beam_done_hit);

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

  // Own record of the owed and released bits, from the accepted requests
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (rst || free_event[s]) begin
        owed[s]     <= 1'b0;
        released[s] <= 1'b0;
      end else if (acquire_good && acquire_slots[s]) begin
        owed[s]     <= acquire_beam;
        released[s] <= 1'b0;
      end else begin
        if (release_hit[s]) begin
          released[s] <= 1'b1;
        end
        if (beam_done_hit[s]) begin
          owed[s] <= 1'b0;
        end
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
    prev_free_event    <= free_event;
    prev_bad_request   <= bad_request;
    prev_release_bad   <= release_bad;
    prev_acquire_bad   <= acquire_bad;
    prev_beam_done_bad <= beam_done_bad;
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
          (state[s] == SLOT_FREE && prev_free_event[s]);
      freed_when_due[s] = !prev_free_event[s] || state[s] == SLOT_FREE;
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
          pair_together[s] = (p != s) && paired[p] && (partner[p] == s) &&
              (state[p] == state[s]) && (owed[p] == owed[s]) && (released[p] == released[s]);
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
  // Owed slots
  // --------------------------------------------------------------------------
  // An owed slot stays in COMPUTE, a released bit only sits on an owed slot,
  // and the design's bits agree with the accepted requests. Compute reads
  // neither data nor index of a slot after its release.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      owed_held[s] = !((slot_owed[s] || owed[s]) && state[s] == SLOT_FREE);
      owed_sound[s] = (!owed[s] || state[s] == SLOT_COMPUTE) &&
          (!released[s] || (state[s] == SLOT_COMPUTE && owed[s]));
      owed_agrees[s] = (slot_owed[s] == owed[s]) && (design_released[s] == released[s]);
      read_before_release[s] = !(slot_read[s] || index_read[s]) ||
          (state[s] == SLOT_COMPUTE && !released[s]);
    end
  end

  // --------------------------------------------------------------------------
  // Beam grant and macros
  // --------------------------------------------------------------------------
  // A request is free unless the compute read of its cycle reaches its macro:
  // same slot, same chunk parity and, in the large build, same antenna half.
  logic [                 1:0] beam_high;
  logic                        compute_high;
  logic [                 1:0] beam_free;
  logic [                 1:0] beam_offer;
  logic                        beam_slot_good;
  logic                        grant_onehot;
  logic                        grant_allowed;
  logic                        grant_progress;
  logic                        grant_prefer;
  logic [NUM_SLOTS*MACROS-1:0] read_macros;
  logic [NUM_SLOTS*MACROS-1:0] beam_macros;
  logic                        macros_apart;
  logic                        read_macros_match;
  logic                        beam_macros_match;

  assign beam_high = HIGH_ANT ? {beam_rd_ant1[`HX_ANT_W-1], beam_rd_ant0[`HX_ANT_W-1]} : 2'b00;
  assign compute_high = HIGH_ANT ? rd_quad[`HX_ANT_W-3] : 1'b0;
  assign beam_slot_good = beam_owns(beam_rd_slot);

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      beam_free[r] = !(rd_valid && rd_slot == beam_rd_slot && rd_chunk[0] == r &&
                       compute_high == beam_high[r]);
    end
  end

  assign beam_offer = beam_rd_req & beam_free & {2{beam_slot_good}};
  assign grant_onehot = (beam_rd_grant != 2'b11);
  assign grant_allowed = (beam_rd_grant & ~beam_offer) == 2'b00;
  assign grant_progress = (beam_offer == 2'b00) || (beam_rd_grant != 2'b00);
  assign grant_prefer = (beam_offer != 2'b11) ||
      (beam_rd_grant == (beam_rd_prefer ? 2'b10 : 2'b01));

  // Macro {ant[5], ant[1:0], parity} of the beam word, and {quad[3], i,
  // chunk[0]} for i = 0..3 of a compute read, each in its own slot
  always_comb begin
    read_macros = '0;
    beam_macros = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int lane = 0; lane < `HX_READ_ANTS; lane++) begin
        if (slot_read[s]) begin
          read_macros[s*MACROS+(int'(compute_high)*8)+lane*2+int'(rd_chunk[0])] = 1'b1;
        end
      end
      for (int r = 0; r < 2; r++) begin
        if (beam_rd_grant[r] && beam_rd_slot == s) begin
          beam_macros[s*MACROS+(int'(beam_high[r])*8)+
              int'(r ? beam_rd_ant1[1:0] : beam_rd_ant0[1:0])*2+r] = 1'b1;
        end
      end
    end
  end

  assign macros_apart = (macro_read & macro_beam) == '0;
  assign read_macros_match = (macro_read == read_macros);
  assign beam_macros_match = (macro_beam == beam_macros);

  // --------------------------------------------------------------------------
  // Beam read latency
  // --------------------------------------------------------------------------
  logic [READ_LATENCY-1:0] beam_pending;
  logic                    beam_latency_good;

  always_ff @(posedge clk) begin
    if (rst) begin
      beam_pending <= '0;
    end else begin
      beam_pending <= {beam_pending[READ_LATENCY-2:0], beam_rd_grant != 2'b00};
    end
  end

  assign beam_latency_good = (beam_rd_data_valid == beam_pending[READ_LATENCY-1]);

  // --------------------------------------------------------------------------
  // Walsh index table
  // --------------------------------------------------------------------------
  // An entry is settled while its slot is READY or COMPUTE, and a read on
  // either port returns the entry of its own cycle HX_FTBUF_RD_LATENCY cycles
  // later.
  logic [NUM_SLOTS*INDEX_W-1:0] prev_entries;
  logic [        NUM_SLOTS-1:0] entry_settled;
  logic [        NUM_SLOTS-1:0] index_owned;
  logic                         index_read_good;
  logic                         beam_index_good;
  logic [          INDEX_W-1:0] index_read_entry;
  logic [          INDEX_W-1:0] beam_index_entry;
  logic [     READ_LATENCY-1:0] index_read_pending;
  logic [     READ_LATENCY-1:0] beam_index_pending;
  logic [          INDEX_W-1:0] index_read_expected  [READ_LATENCY];
  logic [          INDEX_W-1:0] beam_index_expected  [READ_LATENCY];
  logic                         index_data_good;
  logic                         beam_index_data_good;

  assign index_read_good = index_rd_valid && compute_owns(index_rd_slot);
  assign beam_index_good = beam_index_rd_valid && beam_owns(beam_index_rd_slot);

  always_comb begin
    index_read_entry = '0;
    beam_index_entry = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      entry_settled[s] = !(prev_valid && (prev_state[s] == SLOT_READY ||
          prev_state[s] == SLOT_COMPUTE)) ||
          index_entries[s*INDEX_W+:INDEX_W] == prev_entries[s*INDEX_W+:INDEX_W];
      index_owned[s] = (!index_write[s] || state[s] == SLOT_FILL) &&
          (!index_read[s] || state[s] == SLOT_COMPUTE) &&
          (!beam_index_read[s] || (state[s] == SLOT_COMPUTE && owed[s]));
      if (index_rd_slot == s) begin
        index_read_entry = index_entries[s*INDEX_W+:INDEX_W];
      end
      if (beam_index_rd_slot == s) begin
        beam_index_entry = index_entries[s*INDEX_W+:INDEX_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    prev_entries <= index_entries;
    if (rst) begin
      index_read_pending <= '0;
      beam_index_pending <= '0;
    end else begin
      index_read_pending <= {index_read_pending[READ_LATENCY-2:0], index_read_good};
      beam_index_pending <= {beam_index_pending[READ_LATENCY-2:0], beam_index_good};
    end
    index_read_expected[0] <= index_read_entry;
    beam_index_expected[0] <= beam_index_entry;
    for (int stage = 1; stage < READ_LATENCY; stage++) begin
      index_read_expected[stage] <= index_read_expected[stage-1];
      beam_index_expected[stage] <= beam_index_expected[stage-1];
    end
  end

  assign index_data_good = !index_read_pending[READ_LATENCY-1] ||
      index_rd_data == index_read_expected[READ_LATENCY-1];
  assign beam_index_data_good = !beam_index_pending[READ_LATENCY-1] ||
      beam_index_rd_data == beam_index_expected[READ_LATENCY-1];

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
      f_beam_index_data : assert (beam_index_data_good);
      f_queue_sound : assert (queue_sound);
      f_pair_together : assert (&pair_together);
      f_pair_agrees : assert (&pair_agrees);
      f_owed_held : assert (&owed_held);
      f_owed_sound : assert (&owed_sound);
      f_owed_agrees : assert (&owed_agrees);
      f_read_before_release : assert (&read_before_release);
      f_grant_onehot : assert (grant_onehot);
      f_grant_allowed : assert (grant_allowed);
      f_grant_progress : assert (grant_progress);
      f_grant_prefer : assert (grant_prefer);
      f_macros_apart : assert (macros_apart);
      f_read_macros : assert (read_macros_match);
      f_beam_macros : assert (beam_macros_match);
      if (prev_valid) begin
        f_legal_step : assert (&legal_step);
        f_caused_step : assert (&caused_step);
        f_freed_when_due : assert (&freed_when_due);
        f_ready_in_order : assert (&from_head);
        f_error_flag : assert (access_error == prev_bad_request);
        f_no_double_release : assert (!prev_release_bad || access_error);
        f_acquire_ready : assert (!prev_acquire_bad || access_error);
        f_beam_done_owed : assert (!prev_beam_done_bad || access_error);
        f_beam_latency : assert (beam_latency_good);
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

    a_freed_when_due :
    assert property (@(posedge clk) disable iff (inactive) prev_valid |-> freed_when_due[s])
    else $error("slot %0d not FREE after its last release", s);

    a_ready_in_order :
    assert property (@(posedge clk) disable iff (inactive) prev_valid |-> from_head[s])
    else $error("slot %0d entered COMPUTE out of order", s);

    a_owed_held :
    assert property (@(posedge clk) disable iff (inactive) owed_held[s])
    else $error("owed slot %0d went FREE", s);

    a_owed_sound :
    assert property (@(posedge clk) disable iff (inactive) owed_sound[s])
    else $error("slot %0d owed or released outside COMPUTE", s);

    a_owed_agrees :
    assert property (@(posedge clk) disable iff (inactive) owed_agrees[s])
    else $error("owed or released bit of slot %0d disagrees with the requests", s);

    a_read_before_release :
    assert property (@(posedge clk) disable iff (inactive) read_before_release[s])
    else $error("compute read slot %0d after its release", s);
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

  a_beam_index_data :
  assert property (@(posedge clk) disable iff (inactive) beam_index_data_good)
  else $error("beam Walsh index read data differs from the entry at the read");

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

  a_beam_done_owed :
  assert property (@(posedge clk) disable iff (inactive) beam_done_bad |=> access_error)
  else $error("beam release of a frame that is not owed not flagged");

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

  a_beam_latency :
  assert property (@(posedge clk) disable iff (inactive) prev_valid |-> beam_latency_good)
  else $error("beam read data valid is not the grant delayed by HX_FTBUF_RD_LATENCY");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (inactive) grant_onehot)
  else $error("both beam requests granted");

  a_grant_allowed :
  assert property (@(posedge clk) disable iff (inactive) grant_allowed)
  else $error("beam grant of a request that is not made, not free or not of an owed slot");

  a_grant_progress :
  assert property (@(posedge clk) disable iff (inactive) grant_progress)
  else $error("no beam grant although a request is free");

  a_grant_prefer :
  assert property (@(posedge clk) disable iff (inactive) grant_prefer)
  else $error("beam grant ignores beam_rd_prefer");

  a_macros_apart :
  assert property (@(posedge clk) disable iff (inactive) macros_apart)
  else $error("a macro serves a compute read and a beam read in one cycle");

  a_read_macros :
  assert property (@(posedge clk) disable iff (inactive) read_macros_match)
  else $error("compute read enables macros other than its four");

  a_beam_macros :
  assert property (@(posedge clk) disable iff (inactive) beam_macros_match)
  else $error("beam read enables a macro other than the granted word's");

  // Coverage of every slot step and grant case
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
  c_acquire_owed :
  cover property (@(posedge clk) disable iff (inactive) acquire_good && acquire_beam);
  c_compute_first :
  cover property (@(posedge clk) disable iff (inactive) |(release_hit & owed & ~beam_done_hit));
  c_beam_first :
  cover property (@(posedge clk) disable iff (inactive) |(beam_done_hit & ~released & ~release_hit));
  c_both_releases :
  cover property (@(posedge clk) disable iff (inactive) |(beam_done_hit & release_hit));
  c_grant_blocked :
  cover property (@(posedge clk) disable iff (inactive)
      beam_slot_good && beam_rd_req != 2'b00 && (beam_rd_req & beam_free) == 2'b00);
  c_grant_other :
  cover property (@(posedge clk) disable iff (inactive)
      beam_offer != 2'b00 && (beam_rd_req & ~beam_free) != 2'b00);
  c_grant_prefer :
  cover property (@(posedge clk) disable iff (inactive) beam_offer == 2'b11 && beam_rd_prefer);
  c_beam_index_read :
  cover property (@(posedge clk) disable iff (inactive) |beam_index_read);

`endif

endmodule
