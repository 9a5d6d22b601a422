// ============================================================================
// hx_lta_pack_formal.sv : drain acceptance proof harness for hx_lta_pack
// ============================================================================
`include "hx_defs.vh"

module hx_lta_pack_formal (
    input logic                                     clk,
    input logic                                     rst,
    input logic                                     s_drain_valid,
    input logic [                   `HX_UTAG_W-1:0] s_drain_tag,
    input logic                                     drain_reserve,
    input logic                                     frame_skip,
    input logic [                              1:0] frame_skip_units,
    input logic [                              1:0] done_frame,
    input logic [                              1:0] slowest_ahead,
    input logic                                     m_cmp_ready,
    input logic                                     cb_rd_en,
    input logic [$clog2(8*`HX_RMW_BURST_BEATS)-1:0] cb_rd_addr,
    input logic                                     cb_free
);

  logic                      s_drain_ready;
  logic                      drain_room;
  logic [               1:0] frame_ahead;
  logic                      busy;
  logic [`HX_CELL_IDX_W-1:0] cell_reg;
  logic                      covered_reg;

  // Start from reset
  logic                      initial_reg = 1'b1;
  always @(posedge clk) initial_reg <= 1'b0;
  always @(*) if (initial_reg) assume (rst);

  // --------------------------------------------------------------------------
  // Drain source and reservation rules
  // --------------------------------------------------------------------------
  wire accept = s_drain_valid && s_drain_ready;
  wire last = cell_reg == {`HX_CELL_IDX_W{1'b1}};

  logic [`HX_UTAG_W-1:0] held_tag_reg;
  logic held_reg;

  always @(posedge clk) begin
    if (rst) begin
      cell_reg <= '0;
      held_reg <= 1'b0;
    end else begin
      if (accept) cell_reg <= cell_reg + 1'b1;
      held_reg     <= s_drain_valid && !s_drain_ready;
      held_tag_reg <= s_drain_tag;
    end
  end

  // Valid and tag held while the cell waits. Reservations only with room.
  always @(*) begin
    if (!rst && held_reg) begin
      assume (s_drain_valid);
      assume (s_drain_tag == held_tag_reg);
    end
    if (!rst) assume (!drain_reserve || drain_room);
  end

  // --------------------------------------------------------------------------
  // Cells covered by a reservation
  // --------------------------------------------------------------------------
  wire in_progress = cell_reg != '0;
  wire covered = covered_reg || (drain_reserve && in_progress);

  always @(posedge clk) begin
    if (rst) covered_reg <= 1'b0;
    else if (accept && last) covered_reg <= 1'b0;
    else if (drain_reserve && in_progress) covered_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst) begin
      f_source_tracked : assert (cell_reg == u_pack.next_cell_reg);
      f_covered_ready : assert (!covered || s_drain_ready);
      f_covered_in_last_burst : assert (!covered_reg || cell_reg > 8'd192);
    end
  end

  // --------------------------------------------------------------------------
  // Packer of one engine at the large build's sizes
  // --------------------------------------------------------------------------
  hx_lta_pack #(
      .NUM_ENG (`HX_LARGE_NUM_ENG),
      .CB_SLOTS(8)
  ) u_pack (
      .clk             (clk),
      .rst             (rst),
      .s_drain_valid   (s_drain_valid),
      .s_drain_ready   (s_drain_ready),
      .s_drain_re      ({`HX_LTA_W{1'b0}}),
      .s_drain_im      ({`HX_LTA_W{1'b0}}),
      .s_drain_cell    (cell_reg),
      .s_drain_tag     (s_drain_tag),
      .s_drain_last    (last),
      .region0_base    ({`HX_AXI_ADDR_W{1'b0}}),
      .region1_base    ({`HX_AXI_ADDR_W{1'b0}}),
      .frame_skip      (frame_skip),
      .frame_skip_units(frame_skip_units),
      .done_frame      (done_frame),
      .slowest_ahead   (slowest_ahead),
      .frame_ahead     (frame_ahead),
      .drain_room      (drain_room),
      .m_cmp_valid     (),
      .m_cmp_ready     (m_cmp_ready),
      .m_cmp_burst     (),
      .m_cmp_first     (),
      .m_cmp_frame_set (),
      .m_cmp_frame_end (),
      .m_cmp_slot      (),
      .m_cmp_region    (),
      .m_cmp_sub       (),
      .m_skip          (),
      .m_skip_set      (),
      .m_cmp_group     (),
      .cb_rd_en        (cb_rd_en),
      .cb_rd_addr      (cb_rd_addr),
      .cb_rd_data      (),
      .cb_free         (cb_free),
      .busy            (busy)
  );

endmodule

bind hx_lta_pack hx_lta_pack_checker #(
    .CB_SLOTS(CB_SLOTS),
    .COUNT_W (COUNT_W)
) u_pack_checker (
    .clk          (clk),
    .rst          (rst),
    .s_drain_valid(s_drain_valid),
    .s_drain_ready(s_drain_ready),
    .s_drain_cell (s_drain_cell),
    .allocate     (allocate),
    .cb_free      (cb_free),
    .slot_count   (slot_count_reg),
    .room         (room_reg),
    .next_cell    (next_cell_reg),
    .burst_open   (burst_open_reg),
    .frame_skip   (frame_skip),
    .skip_count   (skip_count_reg),
    .skip_step    (skip_step),
    .skip_due     (skip_pending && (units_reg == skip_head_units)),
    .frame_step   (frame_step)
);
