// ============================================================================
// hx_ftbuf_formal.sv : free-input wrapper for the slot ownership proof
// ============================================================================
`include "hx_defs.vh"

module hx_ftbuf_formal (
    input logic                   clk,
    input logic                   rst,
    input logic                   fill_start,
    input logic [ `HX_SLOT_W-1:0] fill_start_slot,
    input logic                   fill_start_pair,
    input logic [ `HX_SLOT_W-1:0] fill_start_slot2,
    input logic                   fill_done,
    input logic [ `HX_SLOT_W-1:0] fill_done_slot,
    input logic                   fill_done_pair,
    input logic [ `HX_SLOT_W-1:0] fill_done_slot2,
    input logic                   wr_valid,
    input logic [ `HX_SLOT_W-1:0] wr_slot,
    input logic [  `HX_ANT_W-1:0] wr_ant,
    input logic [   `HX_CH_W-1:0] wr_ch,
    input logic [`HX_CHUNK_W-2:0] wr_pair,
    input logic [            1:0] wr_data,
    input logic                   acquire,
    input logic [ `HX_SLOT_W-1:0] acquire_slot,
    input logic                   acquire_pair,
    input logic [ `HX_SLOT_W-1:0] acquire_slot2,
    input logic                   acquire_beam,
    input logic                   rd_valid,
    input logic [ `HX_SLOT_W-1:0] rd_slot,
    input logic [  `HX_ANT_W-3:0] rd_quad,
    input logic [   `HX_CH_W-1:0] rd_ch,
    input logic [`HX_CHUNK_W-1:0] rd_chunk,
    input logic                   release_valid,
    input logic [ `HX_SLOT_W-1:0] release_slot,
    input logic                   release_pair,
    input logic [ `HX_SLOT_W-1:0] release_slot2,
    input logic                   index_wr_valid,
    input logic [ `HX_SLOT_W-1:0] index_wr_slot,
    input logic [            1:0] index_wr_data,
    input logic                   index_rd_valid,
    input logic [ `HX_SLOT_W-1:0] index_rd_slot,
    input logic [            1:0] beam_rd_req,
    input logic [ `HX_SLOT_W-1:0] beam_rd_slot,
    input logic [   `HX_CH_W-1:0] beam_rd_ch,
    input logic [`HX_CHUNK_W-2:0] beam_rd_pair,
    input logic [  `HX_ANT_W-1:0] beam_rd_ant0,
    input logic [  `HX_ANT_W-1:0] beam_rd_ant1,
    input logic                   beam_rd_prefer,
    input logic                   beam_index_rd_valid,
    input logic [ `HX_SLOT_W-1:0] beam_index_rd_slot,
    input logic                   beam_done_valid,
    input logic [ `HX_SLOT_W-1:0] beam_done_slot,
    input logic                   beam_done_pair,
    input logic [ `HX_SLOT_W-1:0] beam_done_slot2
);

  logic [`HX_NUM_SLOTS-1:0] slot_free;
  logic [`HX_READ_ANTS-1:0] rd_data;
  logic rd_data_valid;
  logic [`HX_NUM_SLOTS*`HX_SLOT_STATE_W-1:0] slot_state;
  logic ready_valid;
  logic [`HX_SLOT_W-1:0] ready_head;
  logic ready_pair;
  logic [`HX_SLOT_W-1:0] ready_head2;
  logic access_error;
  logic [1:0] index_rd_data;
  logic [1:0] beam_rd_grant;
  logic beam_rd_data;
  logic beam_rd_data_valid;
  logic [1:0] beam_index_rd_data;
  logic [`HX_NUM_SLOTS-1:0] slot_owed;

  // Start from reset
  logic initial_reg = 1'b1;
  always @(posedge clk) initial_reg <= 1'b0;
  always @(*) if (initial_reg) assume (rst);

  // One-bit words and two-bit index entries: the data path plays no part in
  // ownership
  hx_ftbuf #(
      .NUM_ANT(`HX_SMALL_NUM_ANT),
      .WORD_W (1),
      .INDEX_W(2)
  ) u_ftbuf (
      .clk                (clk),
      .rst                (rst),
      .fill_start         (fill_start),
      .fill_start_slot    (fill_start_slot),
      .fill_start_pair    (fill_start_pair),
      .fill_start_slot2   (fill_start_slot2),
      .fill_done          (fill_done),
      .fill_done_slot     (fill_done_slot),
      .fill_done_pair     (fill_done_pair),
      .fill_done_slot2    (fill_done_slot2),
      .wr_valid           (wr_valid),
      .wr_slot            (wr_slot),
      .wr_ant             (wr_ant),
      .wr_ch              (wr_ch),
      .wr_pair            (wr_pair),
      .wr_data            (wr_data),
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
      .index_wr_valid     (index_wr_valid),
      .index_wr_slot      (index_wr_slot),
      .index_wr_data      (index_wr_data),
      .index_rd_valid     (index_rd_valid),
      .index_rd_slot      (index_rd_slot),
      .index_rd_data      (index_rd_data),
      .beam_rd_req        (beam_rd_req),
      .beam_rd_slot       (beam_rd_slot),
      .beam_rd_ch         (beam_rd_ch),
      .beam_rd_pair       (beam_rd_pair),
      .beam_rd_ant0       (beam_rd_ant0),
      .beam_rd_ant1       (beam_rd_ant1),
      .beam_rd_prefer     (beam_rd_prefer),
      .beam_rd_grant      (beam_rd_grant),
      .beam_rd_data       (beam_rd_data),
      .beam_rd_data_valid (beam_rd_data_valid),
      .beam_index_rd_valid(beam_index_rd_valid),
      .beam_index_rd_slot (beam_index_rd_slot),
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

endmodule

bind hx_ftbuf hx_ftbuf_checker #(
    .NUM_ANT(NUM_ANT),
    .MACROS (MACROS),
    .INDEX_W(INDEX_W)
) u_ftbuf_checker (
    .clk                (clk),
    .rst                (rst),
    .fill_start         (fill_start),
    .fill_start_slot    (fill_start_slot),
    .fill_start_pair    (fill_start_pair),
    .fill_start_slot2   (fill_start_slot2),
    .fill_done          (fill_done),
    .fill_done_slot     (fill_done_slot),
    .fill_done_pair     (fill_done_pair),
    .fill_done_slot2    (fill_done_slot2),
    .acquire            (acquire),
    .acquire_slot       (acquire_slot),
    .acquire_pair       (acquire_pair),
    .acquire_slot2      (acquire_slot2),
    .acquire_beam       (acquire_beam),
    .release_valid      (release_valid),
    .release_slot       (release_slot),
    .release_pair       (release_pair),
    .release_slot2      (release_slot2),
    .wr_valid           (wr_valid),
    .wr_slot            (wr_slot),
    .rd_valid           (rd_valid),
    .rd_slot            (rd_slot),
    .rd_quad            (rd_quad),
    .rd_chunk           (rd_chunk),
    .rd_data_valid      (rd_data_valid),
    .slot_write         (slot_write),
    .slot_read          (slot_read),
    .slot_state         (slot_state),
    .queue              (queue_reg),
    .queue_count        (queue_count_reg),
    .design_paired      (paired_reg),
    .design_partner     (partner_flat),
    .design_released    (released_reg),
    .slot_owed          (slot_owed),
    .index_wr_valid     (index_wr_valid),
    .index_wr_slot      (index_wr_slot),
    .index_rd_valid     (index_rd_valid),
    .index_rd_slot      (index_rd_slot),
    .index_write        (index_write),
    .index_read         (index_read),
    .index_entries      (index_entries),
    .index_rd_data      (index_rd_data),
    .beam_rd_req        (beam_rd_req),
    .beam_rd_slot       (beam_rd_slot),
    .beam_rd_ant0       (beam_rd_ant0),
    .beam_rd_ant1       (beam_rd_ant1),
    .beam_rd_prefer     (beam_rd_prefer),
    .beam_rd_grant      (beam_rd_grant),
    .beam_rd_data_valid (beam_rd_data_valid),
    .beam_index_rd_valid(beam_index_rd_valid),
    .beam_index_rd_slot (beam_index_rd_slot),
    .beam_index_read    (beam_index_read),
    .beam_index_rd_data (beam_index_rd_data),
    .beam_done_valid    (beam_done_valid),
    .beam_done_slot     (beam_done_slot),
    .beam_done_pair     (beam_done_pair),
    .beam_done_slot2    (beam_done_slot2),
    .macro_read         (macro_read),
    .macro_beam         (macro_beam),
    .access_error       (access_error)
);
