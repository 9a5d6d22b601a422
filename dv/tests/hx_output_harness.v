// ============================================================================
// hx_output_harness.v : hx_wgt and hx_readout for the tests
// ============================================================================
`include "hx_defs.vh"

module hx_output_harness #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         s_update_valid,
    output wire                         s_update_ready,
    input  wire [      `HX_GROUP_W-1:0] s_update_group,
    input  wire [          NUM_ANT-1:0] s_update_mask,
    input  wire [  `HX_SUB_MASKS_W-1:0] s_update_blocks,
    input  wire [      `HX_NUM_SUB-1:0] s_update_regions,
    output wire                         update_busy,
    output wire                         weight_read_busy,
    output wire                         sweep_busy,
    input  wire                         s_record_valid,
    output wire                         s_record_ready,
    input  wire [        `HX_SUB_W-1:0] s_record_sub,
    input  wire                         s_record_region,
    input  wire [          `HX_T_W-1:0] s_record_index,
    input  wire [        `HX_CFG_W-1:0] s_record_cfg,
    input  wire [   `HX_MAX_BLOCKS-1:0] s_record_blocks,
    input  wire                         s_record_error,
    input  wire [      `HX_WALSH_W-1:0] s_record_walsh,
    output wire                         record_done,
    output wire                         m_info_valid,
    input  wire                         m_info_ready,
    output wire [        `HX_SUB_W-1:0] m_info_sub,
    output wire                         m_info_region,
    output wire [      `HX_GROUP_W-1:0] m_info_group,
    output wire                         m_info_clear,
    input  wire [`HX_FRAME_COUNT_W-1:0] info_frames,
    input  wire                         info_saturated,
    output wire [       `HX_AXIS_W-1:0] m_axis_tdata,
    output wire [  `HX_AXIS_KEEP_W-1:0] m_axis_tkeep,
    output wire                         m_axis_tlast,
    output wire                         m_axis_tvalid,
    input  wire                         m_axis_tready,
    output wire                         m_rd_valid,
    input  wire                         m_rd_ready,
    output wire [   `HX_AXI_ADDR_W-1:0] m_rd_addr,
    output wire [                  7:0] m_rd_len,
    input  wire                         s_rd_valid,
    input  wire [   `HX_AXI_DATA_W-1:0] s_rd_data,
    input  wire                         s_rd_last,
    input  wire                         s_rd_error,
    input  wire [   `HX_AXI_ADDR_W-1:0] region0_base,
    input  wire [   `HX_AXI_ADDR_W-1:0] region1_base,
    output wire                         integration_sent,
    output wire [        `HX_SUB_W-1:0] integration_sent_sub
);

  // --------------------------------------------------------------------------
  // Weight read link
  // --------------------------------------------------------------------------
  wire                      read_valid;
  wire                      read_ready;
  wire                      read_region;
  wire [   `HX_GROUP_W-1:0] read_group;
  wire [`HX_MAX_BLOCKS-1:0] read_blocks;
  wire                      weight_valid;
  wire                      weight_ready;
  wire [    `HX_AXIS_W-1:0] weight_data;
  wire                      weight_last;

  hx_wgt #(
      .NUM_ANT(NUM_ANT)
  ) u_wgt (
      .clk             (clk),
      .rst             (rst),
      .s_update_valid  (s_update_valid),
      .s_update_ready  (s_update_ready),
      .s_update_group  (s_update_group),
      .s_update_mask   (s_update_mask),
      .s_update_blocks (s_update_blocks),
      .s_update_regions(s_update_regions),
      .s_read_valid    (read_valid),
      .s_read_ready    (read_ready),
      .s_read_region   (read_region),
      .s_read_group    (read_group),
      .s_read_blocks   (read_blocks),
      .m_weight_valid  (weight_valid),
      .m_weight_ready  (weight_ready),
      .m_weight_data   (weight_data),
      .m_weight_last   (weight_last),
      .update_busy     (update_busy),
      .read_busy       (weight_read_busy),
      .sweep_busy      (sweep_busy)
  );

  hx_readout #(
      .NUM_ANT(NUM_ANT)
  ) u_readout (
      .clk                 (clk),
      .rst                 (rst),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tkeep        (m_axis_tkeep),
      .m_axis_tlast        (m_axis_tlast),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (m_axis_tready),
      .m_rd_valid          (m_rd_valid),
      .m_rd_ready          (m_rd_ready),
      .m_rd_addr           (m_rd_addr),
      .m_rd_len            (m_rd_len),
      .s_rd_valid          (s_rd_valid),
      .s_rd_data           (s_rd_data),
      .s_rd_last           (s_rd_last),
      .s_rd_error          (s_rd_error),
      .region0_base        (region0_base),
      .region1_base        (region1_base),
      .s_record_valid      (s_record_valid),
      .s_record_ready      (s_record_ready),
      .s_record_sub        (s_record_sub),
      .s_record_region     (s_record_region),
      .s_record_index      (s_record_index),
      .s_record_cfg        (s_record_cfg),
      .s_record_blocks     (s_record_blocks),
      .s_record_error      (s_record_error),
      .s_record_walsh      (s_record_walsh),
      .record_done         (record_done),
      .m_info_valid        (m_info_valid),
      .m_info_ready        (m_info_ready),
      .m_info_sub          (m_info_sub),
      .m_info_region       (m_info_region),
      .m_info_group        (m_info_group),
      .m_info_clear        (m_info_clear),
      .info_frames         (info_frames),
      .info_saturated      (info_saturated),
      .m_read_valid        (read_valid),
      .m_read_ready        (read_ready),
      .m_read_region       (read_region),
      .m_read_group        (read_group),
      .m_read_blocks       (read_blocks),
      .s_weight_valid      (weight_valid),
      .s_weight_ready      (weight_ready),
      .s_weight_data       (weight_data),
      .s_weight_last       (weight_last),
      .weight_read_busy    (weight_read_busy),
      .integration_sent    (integration_sent),
      .integration_sent_sub(integration_sent_sub)
  );

endmodule
