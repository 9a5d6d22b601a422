// ============================================================================
// hx_ftbuf_checker.sv : frame buffer slot ownership rules
// ============================================================================
`include "hx_defs.vh"

module hx_ftbuf_checker #(
    parameter NUM_SLOTS = `HX_NUM_SLOTS
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  fill_start,
    input logic [                `HX_SLOT_W-1:0] fill_start_slot,
    input logic                                  fill_done,
    input logic [                `HX_SLOT_W-1:0] fill_done_slot,
    input logic                                  acquire,
    input logic [                `HX_SLOT_W-1:0] acquire_slot,
    input logic                                  release_valid,
    input logic [                `HX_SLOT_W-1:0] release_slot,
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
  logic [  STATE_W-1:0] state                [NUM_SLOTS];
  logic [  STATE_W-1:0] prev_state           [NUM_SLOTS];
  logic [   SLOT_W-1:0] entry                [NUM_SLOTS];
  logic [   SLOT_W-1:0] prev_head;
  logic [   SLOT_W-1:0] prev_count;
  logic                 prev_valid;
  logic                 prev_fill_start;
  logic [   SLOT_W-1:0] prev_fill_start_slot;
  logic                 prev_fill_done;
  logic [   SLOT_W-1:0] prev_fill_done_slot;
  logic                 prev_acquire;
  logic [   SLOT_W-1:0] prev_acquire_slot;
  logic                 prev_release;
  logic [   SLOT_W-1:0] prev_release_slot;
  logic                 prev_bad_request;
  logic                 prev_release_bad;
  logic                 prev_acquire_bad;
  logic                 release_bad;
  logic                 acquire_bad;
  logic                 read_taken;
  logic [     SLOT_W:0] ready_slots;
  logic                 queue_sound;
  logic                 bad_request;
  logic [NUM_SLOTS-1:0] legal_step;
  logic [NUM_SLOTS-1:0] caused_step;
  logic [NUM_SLOTS-1:0] from_head;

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

  assign release_bad = release_valid && !slot_is(release_slot, SLOT_COMPUTE);
  assign acquire_bad = acquire && !(slot_is(
      acquire_slot, SLOT_READY
  ) && queue_count != 0 && entry[0] == acquire_slot);
  assign bad_request = (fill_start && !slot_is(
      fill_start_slot, SLOT_FREE
  )) || (fill_done && !slot_is(
      fill_done_slot, SLOT_FILL
  )) || acquire_bad || release_bad || (wr_valid && !slot_is(
      wr_slot, SLOT_FILL
  )) || (rd_valid && !slot_is(
      rd_slot, SLOT_COMPUTE
  ));
  assign read_taken = |slot_read;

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

  always_ff @(posedge clk) begin
    prev_valid           <= !rst;
    prev_head            <= entry[0];
    prev_count           <= queue_count[SLOT_W-1:0];
    prev_fill_start      <= fill_start;
    prev_fill_start_slot <= fill_start_slot;
    prev_fill_done       <= fill_done;
    prev_fill_done_slot  <= fill_done_slot;
    prev_acquire         <= acquire;
    prev_acquire_slot    <= acquire_slot;
    prev_release         <= release_valid;
    prev_release_slot    <= release_slot;
    prev_bad_request     <= bad_request;
    prev_release_bad     <= release_bad;
    prev_acquire_bad     <= acquire_bad;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      prev_state[s] <= state[s];
    end
  end

  // Every step of a slot is a legal one, taken for its own request
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      legal_step[s] = (state[s] == prev_state[s]) ||
          (prev_state[s] == SLOT_FREE && state[s] == SLOT_FILL) ||
          (prev_state[s] == SLOT_FILL && state[s] == SLOT_READY) ||
          (prev_state[s] == SLOT_READY && state[s] == SLOT_COMPUTE) ||
          (prev_state[s] == SLOT_COMPUTE && state[s] == SLOT_FREE);
      caused_step[s] = (state[s] == prev_state[s]) ||
          (state[s] == SLOT_FILL && prev_fill_start && prev_fill_start_slot == s) ||
          (state[s] == SLOT_READY && prev_fill_done && prev_fill_done_slot == s) ||
          (state[s] == SLOT_COMPUTE && prev_acquire && prev_acquire_slot == s &&
           prev_head == s) ||
          (state[s] == SLOT_FREE && prev_release && prev_release_slot == s);
      from_head[s] = !(state[s] == SLOT_COMPUTE && prev_state[s] == SLOT_READY) ||
          (prev_acquire && prev_acquire_slot == s && prev_head == s && prev_count != 0);
    end
  end

  // The queue holds exactly the READY slots, each once, head first
  always_comb begin
    ready_slots = '0;
    queue_sound = (queue_count <= NUM_SLOTS);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      ready_slots = ready_slots + (state[s] == SLOT_READY);
      if (s < queue_count) begin
        queue_sound = queue_sound && (entry[s] < NUM_SLOTS) && (state[entry[s]] == SLOT_READY);
        for (int u = 0; u < s; u++) begin
          queue_sound = queue_sound && (entry[u] != entry[s]);
        end
      end
    end
    queue_sound = queue_sound && (ready_slots == queue_count);
  end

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
      f_queue_sound : assert (queue_sound);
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

  a_no_double_release :
  assert property (@(posedge clk) disable iff (inactive) release_bad |=> access_error)
  else $error("release of a slot outside COMPUTE not flagged");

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
  c_refused :
  cover property (@(posedge clk) disable iff (inactive) bad_request);

`endif

endmodule
