// ============================================================================
// hx_output_harness.v : hx_dump, hx_wgt and hx_readout for the tests
// ============================================================================
`include "hx_defs.vh"

module hx_output_harness #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            s_tok_valid,
    output wire                            s_tok_ready,
    input  wire                            s_tok_stop,
    input  wire [             `HX_T_W-1:0] s_tok_t,
    input  wire [         `HX_GROUP_W-1:0] s_tok_group,
    input  wire [          `HX_SLOT_W-1:0] s_tok_slot,
    input  wire [          `HX_SLOT_W-1:0] s_tok_slot2,
    input  wire [             NUM_ANT-1:0] s_tok_mask,
    input  wire [           `HX_CFG_W-1:0] s_tok_cfg,
    input  wire                            s_tok_epoch,
    output wire                            m_frm_valid,
    input  wire                            m_frm_ready,
    output wire [          `HX_SLOT_W-1:0] m_frm_slot,
    output wire [          `HX_SLOT_W-1:0] m_frm_slot2,
    output wire [         `HX_GROUP_W-1:0] m_frm_group,
    output wire [             NUM_ANT-1:0] m_frm_mask,
    output wire [           `HX_CFG_W-1:0] m_frm_cfg,
    output wire                            m_frm_region,
    output wire                            m_frm_first,
    input  wire                            frame_done,
    input  wire                            sat_event,
    input  wire                            sat_region,
    input  wire [         `HX_GROUP_W-1:0] sat_group,
    input  wire                            err_valid,
    input  wire                            err_region,
    output wire                            stop_done,
    output wire                            sweep_busy,
    output wire [2*`HX_REGION_STATE_W-1:0] region_state,
    output wire                            token_held,
    output wire [          `HX_AXIS_W-1:0] m_axis_tdata,
    output wire [     `HX_AXIS_KEEP_W-1:0] m_axis_tkeep,
    output wire                            m_axis_tlast,
    output wire                            m_axis_tvalid,
    input  wire                            m_axis_tready,
    output wire                            m_rd_valid,
    input  wire                            m_rd_ready,
    output wire [      `HX_AXI_ADDR_W-1:0] m_rd_addr,
    output wire [                     7:0] m_rd_len,
    input  wire                            s_rd_valid,
    input  wire [      `HX_AXI_DATA_W-1:0] s_rd_data,
    input  wire                            s_rd_last,
    input  wire                            s_rd_error,
    input  wire [      `HX_AXI_ADDR_W-1:0] region0_base,
    input  wire [      `HX_AXI_ADDR_W-1:0] region1_base,
    output wire                            integration_sent
);

  // --------------------------------------------------------------------------
  // Internal links
  // --------------------------------------------------------------------------
  wire                         update_valid;
  wire                         update_ready;
  wire                         update_region;
  wire [      `HX_GROUP_W-1:0] update_group;
  wire [          NUM_ANT-1:0] update_mask;
  wire                         update_busy;
  wire                         weight_sweep_busy;
  wire                         read_valid;
  wire                         read_ready;
  wire                         read_region;
  wire [      `HX_GROUP_W-1:0] read_group;
  wire                         weight_valid;
  wire                         weight_ready;
  wire [       `HX_AXIS_W-1:0] weight_data;
  wire                         weight_last;
  wire                         read_busy;
  wire                         region_valid;
  wire                         region_id;
  wire [          `HX_T_W-1:0] region_index;
  wire [        `HX_CFG_W-1:0] region_cfg;
  wire                         region_error;
  wire                         region_done;
  wire                         info_valid;
  wire                         info_ready;
  wire [      `HX_GROUP_W-1:0] info_group;
  wire [`HX_FRAME_COUNT_W-1:0] info_frames;
  wire                         info_saturated;

  hx_dump #(
      .NUM_ANT(NUM_ANT)
  ) u_dump (
      .clk            (clk),
      .rst            (rst),
      .s_tok_valid    (s_tok_valid),
      .s_tok_ready    (s_tok_ready),
      .s_tok_stop     (s_tok_stop),
      .s_tok_t        (s_tok_t),
      .s_tok_group    (s_tok_group),
      .s_tok_slot     (s_tok_slot),
      .s_tok_slot2    (s_tok_slot2),
      .s_tok_mask     (s_tok_mask),
      .s_tok_cfg      (s_tok_cfg),
      .s_tok_epoch    (s_tok_epoch),
      .m_frm_valid    (m_frm_valid),
      .m_frm_ready    (m_frm_ready),
      .m_frm_slot     (m_frm_slot),
      .m_frm_slot2    (m_frm_slot2),
      .m_frm_group    (m_frm_group),
      .m_frm_mask     (m_frm_mask),
      .m_frm_cfg      (m_frm_cfg),
      .m_frm_region   (m_frm_region),
      .m_frm_first    (m_frm_first),
      .frame_done     (frame_done),
      .sat_event      (sat_event),
      .sat_region     (sat_region),
      .sat_group      (sat_group),
      .err_valid      (err_valid),
      .err_region     (err_region),
      .m_update_valid (update_valid),
      .m_update_ready (update_ready),
      .m_update_region(update_region),
      .m_update_group (update_group),
      .m_update_mask  (update_mask),
      .wgt_update_busy(update_busy),
      .wgt_sweep_busy (weight_sweep_busy),
      .m_region_valid (region_valid),
      .m_region_id    (region_id),
      .m_region_index (region_index),
      .m_region_cfg   (region_cfg),
      .m_region_error (region_error),
      .region_done    (region_done),
      .s_info_valid   (info_valid),
      .s_info_ready   (info_ready),
      .s_info_group   (info_group),
      .info_frames    (info_frames),
      .info_saturated (info_saturated),
      .stop_done      (stop_done),
      .sweep_busy     (sweep_busy),
      .region_state   (region_state),
      .token_held     (token_held)
  );

  hx_wgt #(
      .NUM_ANT(NUM_ANT)
  ) u_wgt (
      .clk            (clk),
      .rst            (rst),
      .s_update_valid (update_valid),
      .s_update_ready (update_ready),
      .s_update_region(update_region),
      .s_update_group (update_group),
      .s_update_mask  (update_mask),
      .s_read_valid   (read_valid),
      .s_read_ready   (read_ready),
      .s_read_region  (read_region),
      .s_read_group   (read_group),
      .m_weight_valid (weight_valid),
      .m_weight_ready (weight_ready),
      .m_weight_data  (weight_data),
      .m_weight_last  (weight_last),
      .update_busy    (update_busy),
      .read_busy      (read_busy),
      .sweep_busy     (weight_sweep_busy)
  );

  hx_readout #(
      .NUM_ANT(NUM_ANT)
  ) u_readout (
      .clk             (clk),
      .rst             (rst),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tkeep    (m_axis_tkeep),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_rd_valid      (m_rd_valid),
      .m_rd_ready      (m_rd_ready),
      .m_rd_addr       (m_rd_addr),
      .m_rd_len        (m_rd_len),
      .s_rd_valid      (s_rd_valid),
      .s_rd_data       (s_rd_data),
      .s_rd_last       (s_rd_last),
      .s_rd_error      (s_rd_error),
      .region0_base    (region0_base),
      .region1_base    (region1_base),
      .s_region_valid  (region_valid),
      .s_region_id     (region_id),
      .s_region_index  (region_index),
      .s_region_cfg    (region_cfg),
      .s_region_error  (region_error),
      .region_done     (region_done),
      .m_info_valid    (info_valid),
      .m_info_ready    (info_ready),
      .m_info_group    (info_group),
      .info_frames     (info_frames),
      .info_saturated  (info_saturated),
      .m_read_valid    (read_valid),
      .m_read_ready    (read_ready),
      .m_read_region   (read_region),
      .m_read_group    (read_group),
      .s_weight_valid  (weight_valid),
      .s_weight_ready  (weight_ready),
      .s_weight_data   (weight_data),
      .s_weight_last   (weight_last),
      .weight_read_busy(read_busy),
      .integration_sent(integration_sent)
  );

endmodule
