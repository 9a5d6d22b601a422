// ============================================================================
// hx_compute_harness.v : scheduler, operand network, engines and slot model
// ============================================================================
`include "hx_defs.vh"

module hx_compute_harness #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter NUM_ENG = `HX_BUILD_NUM_ENG
) (
    input  wire                                 clk,
    input  wire                                 rst,
    // Frame command
    input  wire                                 s_frm_valid,
    output wire                                 s_frm_ready,
    input  wire [               `HX_SLOT_W-1:0] s_frm_slot,
    input  wire [               `HX_SLOT_W-1:0] s_frm_slot2,
    input  wire [              `HX_GROUP_W-1:0] s_frm_group,
    input  wire [                  NUM_ANT-1:0] s_frm_mask,
    input  wire [                `HX_CFG_W-1:0] s_frm_cfg,
    input  wire [          `HX_SUB_MASKS_W-1:0] s_frm_blocks,
    input  wire [              `HX_NUM_SUB-1:0] s_frm_halves,
    input  wire [              `HX_NUM_SUB-1:0] s_frm_firsts,
    input  wire [                  `HX_T_W-1:0] s_frm_t,
    input  wire [              `HX_WALSH_W-1:0] s_frm_walsh,
    input  wire [               `HX_BEAM_W-1:0] s_frm_beam,
    // Slot loading through the ingest port of the frame buffer
    input  wire                                 load_start,
    input  wire                                 load_valid,
    input  wire [               `HX_SLOT_W-1:0] load_slot,
    input  wire                                 load_pair8,
    input  wire [               `HX_SLOT_W-1:0] load_slot2,
    input  wire [               `HX_SLOT_W-1:0] load_write_slot,
    input  wire [                `HX_ANT_W-1:0] load_ant,
    input  wire [                 `HX_CH_W-1:0] load_ch,
    input  wire [              `HX_CHUNK_W-2:0] load_pair,
    input  wire [       2*`HX_FTBUF_WORD_W-1:0] load_data,
    input  wire                                 load_done,
    input  wire                                 load_index_valid,
    input  wire [               `HX_SLOT_W-1:0] load_index_slot,
    input  wire [`HX_WALSH_INDEX_W*NUM_ANT-1:0] load_index_data,
    // Releases of the beam reader
    input  wire                                 beam_done_valid,
    input  wire [               `HX_SLOT_W-1:0] beam_done_slot,
    input  wire                                 beam_done_pair,
    input  wire [               `HX_SLOT_W-1:0] beam_done_slot2,
    // Drains and the hx_lta side of the reservations
    input  wire [                  NUM_ENG-1:0] ready_offer,
    input  wire [                  NUM_ENG-1:0] room_offer,
    output wire [                  NUM_ENG-1:0] drain_ready,
    output wire [                  NUM_ENG-1:0] drain_room,
    output wire [                  NUM_ENG-1:0] drain_reserve,
    output wire [                  NUM_ENG-1:0] drain_tail,
    output wire [                  NUM_ENG-1:0] drain_valid,
    output wire [        NUM_ENG*`HX_LTA_W-1:0] drain_re,
    output wire [        NUM_ENG*`HX_LTA_W-1:0] drain_im,
    output wire [   NUM_ENG*`HX_CELL_IDX_W-1:0] drain_cell,
    output wire [       NUM_ENG*`HX_UTAG_W-1:0] drain_tag,
    output wire [                  NUM_ENG-1:0] drain_last,
    // Observation
    output wire                                 acquire,
    output wire [               `HX_SLOT_W-1:0] acquire_slot,
    output wire                                 release_valid,
    output wire [               `HX_SLOT_W-1:0] release_slot,
    output wire                                 acquire_beam,
    output wire [            `HX_NUM_SLOTS-1:0] slot_owed,
    output wire                                 beam_frm_valid,
    output wire [               `HX_SLOT_W-1:0] beam_frm_slot,
    output wire [               `HX_SLOT_W-1:0] beam_frm_slot2,
    output wire [                  `HX_T_W-1:0] beam_frm_t,
    output wire [              `HX_GROUP_W-1:0] beam_frm_group,
    output wire [                  NUM_ANT-1:0] beam_frm_mask,
    output wire                                 beam_frm_width,
    output wire [              `HX_WALSH_W-1:0] beam_frm_walsh,
    output wire [               `HX_BEAM_W-1:0] beam_frm_beam,
    output wire [   NUM_ENG*`HX_NUM_STAGES-1:0] stage_en,
    output wire [                  NUM_ENG-1:0] engine_busy,
    output wire [                  NUM_ENG-1:0] frame_skip,
    output wire [                2*NUM_ENG-1:0] frame_skip_units,
    output reg  [               NUM_ENG*32-1:0] toggle_counts,
    output reg  [               NUM_ENG*32-1:0] reserve_counts,
    output wire                                 head_hold,
    output reg  [                         31:0] cycle_count,
    output reg  [                         31:0] hold_count,
    output reg  [                         31:0] reserve_count,
    output reg  [                         31:0] slot_errors,
    output reg  [                         31:0] read_count,
    output reg  [NUM_ENG*`HX_NUM_STAGES*32-1:0] stage_counts,
    output reg  [               NUM_ENG*32-1:0] busy_first,
    output reg  [               NUM_ENG*32-1:0] busy_last
);

  localparam SELECT_W = $clog2(2 * NUM_ANT / `HX_SIG_PER_BLOCK);
  localparam LANES_W = `HX_TILE_DIM * `HX_OPERAND_W;
  localparam SLOTS = `HX_NUM_SLOTS;
  localparam WORD_W = `HX_FTBUF_WORD_W;
  localparam INDEX_W = `HX_WALSH_INDEX_W * NUM_ANT;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The simulator may see a clock edge at time 0, before the test drives
  // rst, so reset is also held until the first edge has passed.
  reg  power_on_reg;
  wire core_rst = rst | power_on_reg;

  initial power_on_reg = 1'b1;

  always @(posedge clk) begin
    power_on_reg <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Scheduler and operand network
  // --------------------------------------------------------------------------
  wire                            chunk_valid;
  wire                            chunk_ready;
  wire [          `HX_SLOT_W-1:0] chunk_slot;
  wire [            `HX_CH_W-1:0] chunk_ch;
  wire [         `HX_CHUNK_W-1:0] chunk_index;
  wire                            chunk_first;
  wire                            chunk_last;
  wire                            chunk_final;
  wire                            chunk_mode;
  wire [         `HX_SHIFT_W-1:0] chunk_shift;
  wire [             NUM_ANT-1:0] chunk_mask;
  wire [             NUM_ENG-1:0] chunk_active;
  wire [    NUM_ENG*SELECT_W-1:0] chunk_row_select;
  wire [    NUM_ENG*SELECT_W-1:0] chunk_col_select;
  wire [  NUM_ENG*`HX_UTAG_W-1:0] chunk_tag;

  wire                            rd_valid;
  wire [          `HX_SLOT_W-1:0] rd_slot;
  wire [           `HX_ANT_W-3:0] rd_quad;
  wire [            `HX_CH_W-1:0] rd_ch;
  wire [         `HX_CHUNK_W-1:0] rd_chunk;
  wire                            rd_final;
  wire [`HX_READ_ANTS*WORD_W-1:0] rd_data;
  wire                            rd_data_valid;

  wire [             NUM_ENG-1:0] lane_sample;
  wire                            lane_last;
  wire [     NUM_ENG*LANES_W-1:0] row_re;
  wire [     NUM_ENG*LANES_W-1:0] row_im;
  wire [     NUM_ENG*LANES_W-1:0] col_re;
  wire [     NUM_ENG*LANES_W-1:0] col_im;
  wire [NUM_ENG*`HX_TILE_DIM-1:0] row_valid;
  wire [NUM_ENG*`HX_TILE_DIM-1:0] col_valid;
  wire [  NUM_ENG*`HX_UTAG_W-1:0] tag;
  wire                            first;
  wire                            last;
  wire [         `HX_SHIFT_W-1:0] shift;
  wire                            acquire_pair;
  wire [          `HX_SLOT_W-1:0] acquire_slot2;
  wire                            release_pair;
  wire [          `HX_SLOT_W-1:0] release_slot2;
  wire                            chunk_hold;
  wire [        `HX_CHUNK8_W-1:0] chunk_hold_time;
  wire                            chunk_width;
  wire [          `HX_SLOT_W-1:0] chunk_partner;
  wire                            rd_pair;
  wire [          `HX_SLOT_W-1:0] rd_partner;
  wire [             NUM_ENG-1:0] head_open;
  wire [             NUM_ENG-1:0] head_reserve;
  wire                            chunk_start;
  wire [         `HX_WALSH_W-1:0] chunk_walsh;
  wire                            index_rd_valid;
  wire [          `HX_SLOT_W-1:0] index_rd_slot;
  wire [             INDEX_W-1:0] index_rd_data;

  hx_tsched #(
      .NUM_ANT(NUM_ANT),
      .NUM_ENG(NUM_ENG)
  ) u_tsched (
      .clk               (clk),
      .rst               (core_rst),
      .s_frm_valid       (s_frm_valid),
      .s_frm_ready       (s_frm_ready),
      .s_frm_slot        (s_frm_slot),
      .s_frm_slot2       (s_frm_slot2),
      .s_frm_group       (s_frm_group),
      .s_frm_mask        (s_frm_mask),
      .s_frm_cfg         (s_frm_cfg),
      .s_frm_blocks      (s_frm_blocks),
      .s_frm_halves      (s_frm_halves),
      .s_frm_firsts      (s_frm_firsts),
      .s_frm_t           (s_frm_t),
      .s_frm_walsh       (s_frm_walsh),
      .s_frm_beam        (s_frm_beam),
      .acquire           (acquire),
      .acquire_slot      (acquire_slot),
      .acquire_pair      (acquire_pair),
      .acquire_slot2     (acquire_slot2),
      .acquire_beam      (acquire_beam),
      .release_valid     (release_valid),
      .release_slot      (release_slot),
      .release_pair      (release_pair),
      .release_slot2     (release_slot2),
      .rd_valid          (rd_valid),
      .rd_slot           (rd_slot),
      .rd_final          (rd_final),
      .rd_pair           (rd_pair),
      .rd_partner        (rd_partner),
      .m_chunk_valid     (chunk_valid),
      .m_chunk_ready     (chunk_ready),
      .m_chunk_slot      (chunk_slot),
      .m_chunk_ch        (chunk_ch),
      .m_chunk_index     (chunk_index),
      .m_chunk_first     (chunk_first),
      .m_chunk_last      (chunk_last),
      .m_chunk_final     (chunk_final),
      .m_chunk_hold      (chunk_hold),
      .m_chunk_hold_time (chunk_hold_time),
      .m_chunk_mode      (chunk_mode),
      .m_chunk_width     (chunk_width),
      .m_chunk_partner   (chunk_partner),
      .m_chunk_shift     (chunk_shift),
      .m_chunk_mask      (chunk_mask),
      .m_chunk_active    (chunk_active),
      .m_chunk_row_select(chunk_row_select),
      .m_chunk_col_select(chunk_col_select),
      .m_chunk_tag       (chunk_tag),
      .m_chunk_start     (chunk_start),
      .m_chunk_walsh     (chunk_walsh),
      .head_open         (head_open),
      .head_reserve      (head_reserve),
      .lane_sample       (lane_sample),
      .lane_last         (lane_last),
      .stage_en          (stage_en),
      .drain_tail        (drain_tail),
      .drain_room        (drain_room),
      .drain_reserve     (drain_reserve),
      .frame_skip        (frame_skip),
      .frame_skip_units  (frame_skip_units),
      .engine_busy       (engine_busy),
      .beam_frm_valid    (beam_frm_valid),
      .beam_frm_slot     (beam_frm_slot),
      .beam_frm_slot2    (beam_frm_slot2),
      .beam_frm_t        (beam_frm_t),
      .beam_frm_group    (beam_frm_group),
      .beam_frm_mask     (beam_frm_mask),
      .beam_frm_width    (beam_frm_width),
      .beam_frm_walsh    (beam_frm_walsh),
      .beam_frm_beam     (beam_frm_beam)
  );

  hx_opnet #(
      .NUM_ANT(NUM_ANT),
      .NUM_ENG(NUM_ENG)
  ) u_opnet (
      .clk               (clk),
      .rst               (core_rst),
      .s_chunk_valid     (chunk_valid),
      .s_chunk_ready     (chunk_ready),
      .s_chunk_slot      (chunk_slot),
      .s_chunk_ch        (chunk_ch),
      .s_chunk_index     (chunk_index),
      .s_chunk_first     (chunk_first),
      .s_chunk_last      (chunk_last),
      .s_chunk_final     (chunk_final),
      .s_chunk_hold      (chunk_hold),
      .s_chunk_hold_time (chunk_hold_time),
      .s_chunk_mode      (chunk_mode),
      .s_chunk_width     (chunk_width),
      .s_chunk_partner   (chunk_partner),
      .s_chunk_shift     (chunk_shift),
      .s_chunk_mask      (chunk_mask),
      .s_chunk_active    (chunk_active),
      .s_chunk_row_select(chunk_row_select),
      .s_chunk_col_select(chunk_col_select),
      .s_chunk_tag       (chunk_tag),
      .s_chunk_start     (chunk_start),
      .s_chunk_walsh     (chunk_walsh),
      .rd_valid          (rd_valid),
      .rd_slot           (rd_slot),
      .rd_quad           (rd_quad),
      .rd_ch             (rd_ch),
      .rd_chunk          (rd_chunk),
      .rd_final          (rd_final),
      .rd_pair           (rd_pair),
      .rd_partner        (rd_partner),
      .rd_data           (rd_data),
      .rd_data_valid     (rd_data_valid),
      .index_rd_valid    (index_rd_valid),
      .index_rd_slot     (index_rd_slot),
      .index_rd_data     (index_rd_data),
      .head_open         (head_open),
      .head_reserve      (head_reserve),
      .lane_sample       (lane_sample),
      .lane_last         (lane_last),
      .row_re            (row_re),
      .row_im            (row_im),
      .col_re            (col_re),
      .col_im            (col_im),
      .row_valid         (row_valid),
      .col_valid         (col_valid),
      .tag               (tag),
      .first             (first),
      .last              (last),
      .shift             (shift)
  );

  // --------------------------------------------------------------------------
  // Engines
  // --------------------------------------------------------------------------
  genvar e;
  generate
    for (e = 0; e < NUM_ENG; e = e + 1) begin : gen_engine
      hx_tile #(
          .DIM  (`HX_TILE_DIM),
          .ACC_W(`HX_ACC_W),
          .TAG_W(`HX_UTAG_W)
      ) u_tile (
          .clk          (clk),
          .rst          (core_rst),
          .stage_en     (stage_en[e*`HX_NUM_STAGES+:`HX_NUM_STAGES]),
          .s_row_re     (row_re[e*LANES_W+:LANES_W]),
          .s_row_im     (row_im[e*LANES_W+:LANES_W]),
          .s_col_re     (col_re[e*LANES_W+:LANES_W]),
          .s_col_im     (col_im[e*LANES_W+:LANES_W]),
          .s_row_valid  (row_valid[e*`HX_TILE_DIM+:`HX_TILE_DIM]),
          .s_col_valid  (col_valid[e*`HX_TILE_DIM+:`HX_TILE_DIM]),
          .s_first      (first),
          .s_last       (last),
          .s_shift      (shift),
          .s_tag        (tag[e*`HX_UTAG_W+:`HX_UTAG_W]),
          .drain_tail   (drain_tail[e]),
          .m_drain_valid(drain_valid[e]),
          .m_drain_ready(drain_ready[e]),
          .m_drain_re   (drain_re[e*`HX_LTA_W+:`HX_LTA_W]),
          .m_drain_im   (drain_im[e*`HX_LTA_W+:`HX_LTA_W]),
          .m_drain_cell (drain_cell[e*`HX_CELL_IDX_W+:`HX_CELL_IDX_W]),
          .m_drain_tag  (drain_tag[e*`HX_UTAG_W+:`HX_UTAG_W]),
          .m_drain_last (drain_last[e])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Drain side of hx_lta
  // --------------------------------------------------------------------------
  // Room and ready are flops. The test offers both at random. A reservation
  // made while a drain is in progress holds ready high from the next cycle
  // until that drain's last cell is accepted.
  reg [NUM_ENG-1:0] room_reg;
  reg [NUM_ENG-1:0] ready_reg;
  reg [NUM_ENG-1:0] reserved_reg;
  reg [NUM_ENG-1:0] in_drain_reg;

  wire [NUM_ENG-1:0] accept = drain_valid & ready_reg;
  wire [NUM_ENG-1:0] accept_last = accept & drain_last;
  wire [NUM_ENG-1:0] in_drain_next = (in_drain_reg | accept) & ~accept_last;
  wire [NUM_ENG-1:0] reserved_next = (reserved_reg | (drain_reserve & (in_drain_reg | drain_valid))) &
      ~accept_last;

  always @(posedge clk) begin
    if (core_rst) begin
      room_reg     <= {NUM_ENG{1'b0}};
      ready_reg    <= {NUM_ENG{1'b0}};
      reserved_reg <= {NUM_ENG{1'b0}};
      in_drain_reg <= {NUM_ENG{1'b0}};
    end else begin
      room_reg     <= room_offer;
      ready_reg    <= ready_offer | reserved_next;
      reserved_reg <= reserved_next;
      in_drain_reg <= in_drain_next;
    end
  end

  assign drain_room  = room_reg;
  assign drain_ready = ready_reg;

  // --------------------------------------------------------------------------
  // Frame buffer
  // --------------------------------------------------------------------------
  wire                              access_error;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 SLOTS-1:0] slot_free;
  wire [SLOTS*`HX_SLOT_STATE_W-1:0] slot_state;
  wire                              ready_valid;
  wire [            `HX_SLOT_W-1:0] ready_head;
  wire                              ready_pair;
  wire [            `HX_SLOT_W-1:0] ready_head2;
  wire [                       1:0] beam_rd_grant;
  wire [                WORD_W-1:0] beam_rd_data;
  wire                              beam_rd_data_valid;
  wire [               INDEX_W-1:0] beam_index_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  hx_ftbuf #(
      .NUM_ANT(NUM_ANT)
  ) u_ftbuf (
      .clk                (clk),
      .rst                (core_rst),
      .fill_start         (load_start),
      .fill_start_slot    (load_slot),
      .fill_start_pair    (load_pair8),
      .fill_start_slot2   (load_slot2),
      .fill_done          (load_done),
      .fill_done_slot     (load_slot),
      .fill_done_pair     (load_pair8),
      .fill_done_slot2    (load_slot2),
      .wr_valid           (load_valid),
      .wr_slot            (load_write_slot),
      .wr_ant             (load_ant),
      .wr_ch              (load_ch),
      .wr_pair            (load_pair),
      .wr_data            (load_data),
      .slot_free          (slot_free),
      .acquire            (acquire),
      .acquire_slot       (acquire_slot),
      .acquire_pair       (acquire_pair),
      .acquire_slot2      (acquire_slot2),
      .acquire_beam       (acquire_beam),
      .rd_valid           (rd_valid),
      .rd_slot            (rd_slot),
      .rd_quad            (rd_quad),
      .rd_ch              (rd_ch),
      .rd_chunk           (rd_chunk),
      .rd_data            (rd_data),
      .rd_data_valid      (rd_data_valid),
      .release_valid      (release_valid),
      .release_slot       (release_slot),
      .release_pair       (release_pair),
      .release_slot2      (release_slot2),
      .index_wr_valid     (load_index_valid),
      .index_wr_slot      (load_index_slot),
      .index_wr_data      (load_index_data),
      .index_rd_valid     (index_rd_valid),
      .index_rd_slot      (index_rd_slot),
      .index_rd_data      (index_rd_data),
      .beam_rd_req        (2'b00),
      .beam_rd_slot       ({`HX_SLOT_W{1'b0}}),
      .beam_rd_ch         ({`HX_CH_W{1'b0}}),
      .beam_rd_pair       ({(`HX_CHUNK_W - 1) {1'b0}}),
      .beam_rd_ant0       ({`HX_ANT_W{1'b0}}),
      .beam_rd_ant1       ({`HX_ANT_W{1'b0}}),
      .beam_rd_prefer     (1'b0),
      .beam_rd_grant      (beam_rd_grant),
      .beam_rd_data       (beam_rd_data),
      .beam_rd_data_valid (beam_rd_data_valid),
      .beam_index_rd_valid(1'b0),
      .beam_index_rd_slot ({`HX_SLOT_W{1'b0}}),
      .beam_index_rd_data (beam_index_rd_data),
      .beam_done_valid    (beam_done_valid),
      .beam_done_slot     (beam_done_slot),
      .beam_done_pair     (beam_done_pair),
      .beam_done_slot2    (beam_done_slot2),
      .slot_owed          (slot_owed),
      .slot_state         (slot_state),
      .ready_valid        (ready_valid),
      .ready_head         (ready_head),
      .ready_pair         (ready_pair),
      .ready_head2        (ready_head2),
      .access_error       (access_error)
  );

  assign head_hold = ~u_opnet.flow;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // Enables of every stage, and the first and last busy cycle of each engine
  reg     [NUM_ENG-1:0] busy_seen;
  integer               engine;
  integer               stage;

  always @(posedge clk) begin
    if (core_rst) begin
      stage_counts <= {NUM_ENG * `HX_NUM_STAGES * 32{1'b0}};
      busy_first   <= {NUM_ENG * 32{1'b0}};
      busy_last    <= {NUM_ENG * 32{1'b0}};
      busy_seen    <= {NUM_ENG{1'b0}};
    end else begin
      for (engine = 0; engine < NUM_ENG; engine = engine + 1) begin
        for (stage = 0; stage < `HX_NUM_STAGES; stage = stage + 1) begin
          if (stage_en[engine*`HX_NUM_STAGES+stage]) begin
            stage_counts[(engine*`HX_NUM_STAGES+stage)*32+:32] <=
                stage_counts[(engine*`HX_NUM_STAGES+stage)*32+:32] + 32'd1;
          end
        end
        if (engine_busy[engine]) begin
          busy_seen[engine]        <= 1'b1;
          busy_last[engine*32+:32] <= cycle_count;
          if (!busy_seen[engine]) begin
            busy_first[engine*32+:32] <= cycle_count;
          end
        end
      end
    end
  end

  // Operand register changes and reservations of each engine
  reg [NUM_ENG*LANES_W-1:0] row_re_last;
  reg [NUM_ENG*LANES_W-1:0] row_im_last;
  reg [NUM_ENG*LANES_W-1:0] col_re_last;
  reg [NUM_ENG*LANES_W-1:0] col_im_last;

  always @(posedge clk) begin
    row_re_last <= row_re;
    row_im_last <= row_im;
    col_re_last <= col_re;
    col_im_last <= col_im;
    if (core_rst) begin
      toggle_counts  <= {NUM_ENG * 32{1'b0}};
      reserve_counts <= {NUM_ENG * 32{1'b0}};
    end else begin
      for (engine = 0; engine < NUM_ENG; engine = engine + 1) begin
        if ((row_re[engine*LANES_W+:LANES_W] != row_re_last[engine*LANES_W+:LANES_W]) ||
            (row_im[engine*LANES_W+:LANES_W] != row_im_last[engine*LANES_W+:LANES_W]) ||
            (col_re[engine*LANES_W+:LANES_W] != col_re_last[engine*LANES_W+:LANES_W]) ||
            (col_im[engine*LANES_W+:LANES_W] != col_im_last[engine*LANES_W+:LANES_W])) begin
          toggle_counts[engine*32+:32] <= toggle_counts[engine*32+:32] + 32'd1;
        end
        if (drain_reserve[engine]) begin
          reserve_counts[engine*32+:32] <= reserve_counts[engine*32+:32] + 32'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (core_rst) begin
      slot_errors  <= 32'd0;
      read_count   <= 32'd0;
      cycle_count   <= 32'd0;
      hold_count    <= 32'd0;
      reserve_count <= 32'd0;
    end else begin
      cycle_count <= cycle_count + 32'd1;
      if (head_hold) begin
        hold_count <= hold_count + 32'd1;
      end
      if (|drain_reserve) begin
        reserve_count <= reserve_count + 32'd1;
      end
      if (access_error) begin
        slot_errors <= slot_errors + 32'd1;
      end
      if (rd_valid) begin
        read_count <= read_count + 32'd1;
      end
    end
  end

endmodule
