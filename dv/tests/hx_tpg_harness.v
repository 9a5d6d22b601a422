// ============================================================================
// hx_tpg_harness.v : hx_csr and hx_tpg for the unit tests
// ============================================================================
`include "hx_defs.vh"
`include "hx_regs.vh"

module hx_tpg_harness #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter NUM_ENG = `HX_BUILD_NUM_ENG
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [`HX_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`HX_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [                1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [`HX_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [`HX_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    input  wire [     `HX_AXIS_W-1:0] s_axis_tdata,
    input  wire [`HX_AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  wire                       s_axis_tlast,
    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,
    output wire [     `HX_AXIS_W-1:0] m_axis_tdata,
    output wire [`HX_AXIS_KEEP_W-1:0] m_axis_tkeep,
    output wire                       m_axis_tlast,
    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    input  wire                       stop_done,
    output wire                       running,
    output wire                       ext_discarded
);

  // --------------------------------------------------------------------------
  // Register block
  // --------------------------------------------------------------------------
  wire                                 tpg_enable;
  wire                                 tpg_pattern;
  wire                                 tpg_width;
  wire [        `HX_GROUP_COUNT_W-1:0] tpg_groups;
  wire [                         31:0] tpg_period;
  wire [                         31:0] tpg_seed;
  wire [                  `HX_T_W-1:0] tpg_t0;
  wire [                  NUM_ANT-1:0] tpg_ant;
  wire [                `HX_CFG_W-1:0] cfg_shadow;
  wire [                  NUM_ANT-1:0] ant_enable_shadow;
  wire                                 run_start;
  wire                                 run_stop;
  wire                                 commit;
  wire [           `HX_AXI_ADDR_W-1:0] region0_base;
  wire [           `HX_AXI_ADDR_W-1:0] region1_base;
  wire [                         31:0] close_timeout;
  wire [                          7:0] ahead_limit;
  wire [                          6:0] quorum;
  wire                                 irq;
  wire [           `HX_NUM_EVENTS-1:0] events;
  wire [          `HX_SUB_MASKS_W-1:0] sub_blocks_shadow;
  wire [      `HX_SUB_INTERVALS_W-1:0] sub_intervals_shadow;
  wire [              `HX_NUM_SUB-1:0] commit_subs;
  wire [              `HX_NUM_SUB-1:0] sk_enable_shadow;
  wire [         `HX_SK_WINDOWS_W-1:0] sk_windows_shadow;
  wire [              `HX_WALSH_W-1:0] walsh_shadow;
  wire [`HX_WALSH_INDEX_W*NUM_ANT-1:0] walsh_index_shadow;
  wire                                 commit_timed;
  wire [                  `HX_T_W-1:0] commit_time;
  reg                                  commit_ack_reg;
  wire [               `HX_BEAM_W-1:0] beam_shadow;
  wire                                 win_valid;
  wire                                 win_write;
  wire                                 win_bank;
  wire [           `HX_BEAM_IDX_W-1:0] win_beam;
  wire [                `HX_ANT_W-1:0] win_ant;
  wire                                 win_word;
  wire [          `HX_AXIL_DATA_W-1:0] win_wdata;

  // Stands in for hx_ingest, which takes every commit one cycle after it
  always @(posedge clk) begin
    if (rst) begin
      commit_ack_reg <= 1'b0;
    end else begin
      commit_ack_reg <= commit;
    end
  end

  assign events = {
    {(`HX_NUM_EVENTS - `HX_EV_EXT_DISCARDED - 1) {1'b0}},
    ext_discarded,
    {`HX_EV_EXT_DISCARDED{1'b0}}
  };

  hx_csr #(
      .NUM_ANT(NUM_ANT),
      .NUM_ENG(NUM_ENG)
  ) csr (
      .clk                 (clk),
      .rst                 (rst),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .irq                 (irq),
      .run_start           (run_start),
      .run_stop            (run_stop),
      .running             (running),
      .commit              (commit),
      .cfg_shadow          (cfg_shadow),
      .ant_enable_shadow   (ant_enable_shadow),
      .commit_pending      (1'b0),
      .commit_done         (1'b0),
      .cfg_active          (cfg_shadow),
      .ant_enable_active   (ant_enable_shadow),
      .sub_blocks_shadow   (sub_blocks_shadow),
      .sub_intervals_shadow(sub_intervals_shadow),
      .commit_subs         (commit_subs),
      .sub_blocks_active   (sub_blocks_shadow),
      .sub_intervals_active(sub_intervals_shadow),
      .sk_enable_shadow    (sk_enable_shadow),
      .sk_windows_shadow   (sk_windows_shadow),
      .sk_enable_active    (sk_enable_shadow),
      .sk_windows_active   (sk_windows_shadow),
      .walsh_shadow        (walsh_shadow),
      .walsh_index_shadow  (walsh_index_shadow),
      .walsh_active        (walsh_shadow),
      .walsh_index_active  (walsh_index_shadow),
      .commit_timed        (commit_timed),
      .commit_time         (commit_time),
      .commit_ack          (commit_ack_reg),
      .commit_late         (1'b0),
      .commit_tc           ({`HX_T_W{1'b0}}),
      .beam_shadow         (beam_shadow),
      .beam_active         (beam_shadow),
      .bank_frames         ({`HX_BEAM_BANKS{1'b0}}),
      .beam_sat_count      ({`HX_BEAM_SAT_COUNT_W{1'b0}}),
      .win_valid           (win_valid),
      .win_write           (win_write),
      .win_bank            (win_bank),
      .win_beam            (win_beam),
      .win_ant             (win_ant),
      .win_word            (win_word),
      .win_wdata           (win_wdata),
      .win_done            (win_valid),
      .win_rdata           ({`HX_AXIL_DATA_W{1'b0}}),
      .sk_flag             (1'b0),
      .sk_flag_ant         ({`HX_ANT_W{1'b0}}),
      .region0_base        (region0_base),
      .region1_base        (region1_base),
      .close_timeout       (close_timeout),
      .ahead_limit         (ahead_limit),
      .quorum              (quorum),
      .tpg_enable          (tpg_enable),
      .tpg_pattern         (tpg_pattern),
      .tpg_width           (tpg_width),
      .tpg_groups          (tpg_groups),
      .tpg_period          (tpg_period),
      .tpg_seed            (tpg_seed),
      .tpg_t0              (tpg_t0),
      .tpg_ant             (tpg_ant),
      .stop_done           (stop_done),
      .sweep_busy          (1'b0),
      .record_state        ({(2 * `HX_NUM_RECORDS) {1'b0}}),
      .events              (events),
      .integration_sent_sub({`HX_SUB_W{1'b0}}),
      .engine_busy         ({NUM_ENG{1'b0}})
  );

  // --------------------------------------------------------------------------
  // Pattern source
  // --------------------------------------------------------------------------
  hx_tpg #(
      .NUM_ANT(NUM_ANT)
  ) tpg (
      .clk               (clk),
      .rst               (rst),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tkeep      (s_axis_tkeep),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tkeep      (m_axis_tkeep),
      .m_axis_tlast      (m_axis_tlast),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .tpg_enable        (tpg_enable),
      .tpg_pattern       (tpg_pattern),
      .tpg_width         (tpg_width),
      .tpg_groups        (tpg_groups),
      .tpg_period        (tpg_period),
      .tpg_seed          (tpg_seed),
      .tpg_t0            (tpg_t0),
      .tpg_ant           (tpg_ant),
      .running           (running),
      .walsh_shadow      (walsh_shadow),
      .walsh_index_shadow(walsh_index_shadow),
      .ext_discarded     (ext_discarded)
  );

  // Outputs the harness does not use
  wire unused_outputs = ^{
    irq,
    run_start,
    run_stop,
    commit,
    commit_subs,
    commit_timed,
    commit_time,
    region0_base,
    region1_base,
    close_timeout,
    ahead_limit,
    quorum,
    win_write,
    win_bank,
    win_beam,
    win_ant,
    win_word,
    win_wdata
  };

endmodule
