// ============================================================================
// hx_xeng.v : Holbrook-XENG X-engine top level
// ============================================================================
`include "hx_defs.vh"

module hx_xeng #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter NUM_ENG = `HX_BUILD_NUM_ENG
) (
    input  wire                         clk,
    input  wire                         rst_n,
    output wire                         irq,
    // Input packets
    input  wire [       `HX_AXIS_W-1:0] s_axis_tdata,
    input  wire [  `HX_AXIS_KEEP_W-1:0] s_axis_tkeep,
    input  wire                         s_axis_tlast,
    input  wire                         s_axis_tvalid,
    output wire                         s_axis_tready,
    // Output packets
    output wire [       `HX_AXIS_W-1:0] m_axis_tdata,
    output wire [  `HX_AXIS_KEEP_W-1:0] m_axis_tkeep,
    output wire                         m_axis_tlast,
    output wire                         m_axis_tvalid,
    input  wire                         m_axis_tready,
    // Beam packets
    output wire [       `HX_AXIS_W-1:0] m_axis_beam_tdata,
    output wire [  `HX_AXIS_KEEP_W-1:0] m_axis_beam_tkeep,
    output wire                         m_axis_beam_tlast,
    output wire                         m_axis_beam_tvalid,
    input  wire                         m_axis_beam_tready,
    // External memory
    output wire [     `HX_AXI_ID_W-1:0] m_axi_awid,
    output wire [   `HX_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                  7:0] m_axi_awlen,
    output wire [                  2:0] m_axi_awsize,
    output wire [                  1:0] m_axi_awburst,
    output wire                         m_axi_awlock,
    output wire [                  3:0] m_axi_awcache,
    output wire [                  2:0] m_axi_awprot,
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [   `HX_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [   `HX_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                         m_axi_wlast,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    input  wire [     `HX_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                  1:0] m_axi_bresp,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,
    output wire [     `HX_AXI_ID_W-1:0] m_axi_arid,
    output wire [   `HX_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                  7:0] m_axi_arlen,
    output wire [                  2:0] m_axi_arsize,
    output wire [                  1:0] m_axi_arburst,
    output wire                         m_axi_arlock,
    output wire [                  3:0] m_axi_arcache,
    output wire [                  2:0] m_axi_arprot,
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    input  wire [     `HX_AXI_ID_W-1:0] m_axi_rid,
    input  wire [   `HX_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                  1:0] m_axi_rresp,
    input  wire                         m_axi_rlast,
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready,
    // Registers
    input  wire [  `HX_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                  2:0] s_axil_awprot,
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [  `HX_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [`HX_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    output wire [                  1:0] s_axil_bresp,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    input  wire [  `HX_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                  2:0] s_axil_arprot,
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    output wire [  `HX_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                  1:0] s_axil_rresp,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready
);

  // --------------------------------------------------------------------------
  // Build check
  // --------------------------------------------------------------------------
  localparam LARGE = (NUM_ANT == `HX_LARGE_NUM_ANT) && (NUM_ENG == `HX_LARGE_NUM_ENG);
  localparam SMALL = (NUM_ANT == `HX_SMALL_NUM_ANT) && (NUM_ENG == `HX_SMALL_NUM_ENG);
  localparam SELECT_W = $clog2(2 * NUM_ANT / `HX_SIG_PER_BLOCK);
  localparam LANES_W = `HX_TILE_DIM * `HX_OPERAND_W;

  generate
    if (!LARGE && !SMALL) begin : g_illegal_build
      // Only the large and small builds exist; any other pair stops elaboration
      hx_illegal_build_parameters illegal_build ();
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  localparam RESET_CSR = 0;
  localparam RESET_TPG = 1;
  localparam RESET_INGEST = 2;
  localparam RESET_FTBUF = 3;
  localparam RESET_DUMP = 4;
  localparam RESET_WGT = 5;
  localparam RESET_TSCHED = 6;
  localparam RESET_OPNET = 7;
  localparam RESET_LTA = 8;
  localparam RESET_READOUT = 9;
  localparam RESET_BEAM = 10;
  localparam RESET_ENGINE = 11;
  localparam RESET_COPIES = RESET_ENGINE + NUM_ENG;

  wire                    rst;
  wire [RESET_COPIES-1:0] unit_rst;

  hx_reset_sync reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  // Unit copies
  hx_reset_copy #(
      .COPIES(RESET_COPIES)
  ) reset_copy (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(unit_rst)
  );

  wire               csr_rst = unit_rst[RESET_CSR];
  wire               tpg_rst = unit_rst[RESET_TPG];
  wire               ingest_rst = unit_rst[RESET_INGEST];
  wire               ftbuf_rst = unit_rst[RESET_FTBUF];
  wire               dump_rst = unit_rst[RESET_DUMP];
  wire               wgt_rst = unit_rst[RESET_WGT];
  wire               tsched_rst = unit_rst[RESET_TSCHED];
  wire               opnet_rst = unit_rst[RESET_OPNET];
  wire               lta_rst = unit_rst[RESET_LTA];
  wire               readout_rst = unit_rst[RESET_READOUT];
  wire               beam_rst = unit_rst[RESET_BEAM];
  wire [NUM_ENG-1:0] engine_rst = unit_rst[RESET_ENGINE+:NUM_ENG];

  // --------------------------------------------------------------------------
  // Port gates
  // --------------------------------------------------------------------------
  // rst_n enters the gates without a register, so that every port is quiet
  // from time 0 and at once when rst_n falls, before the synchronizer has
  // seen an edge. It is the one input with a path to the outputs.
  wire               axil_open = rst_n & ~rst & ~csr_rst;
  wire               input_open = rst_n & ~rst & ~tpg_rst & ~ingest_rst;
  wire               output_open = rst_n & ~rst & ~readout_rst;
  wire               memory_open = rst_n & ~rst & ~lta_rst;
  wire               beam_open = rst_n & ~rst & ~beam_rst;

  // Register port
  wire               s_axil_awvalid_unit = s_axil_awvalid & axil_open;
  wire               s_axil_awready_unit;
  wire               s_axil_wvalid_unit = s_axil_wvalid & axil_open;
  wire               s_axil_wready_unit;
  wire               s_axil_bvalid_unit;
  wire               s_axil_bready_unit = s_axil_bready & axil_open;
  wire               s_axil_arvalid_unit = s_axil_arvalid & axil_open;
  wire               s_axil_arready_unit;
  wire               s_axil_rvalid_unit;
  wire               s_axil_rready_unit = s_axil_rready & axil_open;
  wire               irq_unit;

  assign s_axil_awready = s_axil_awready_unit & axil_open;
  assign s_axil_wready  = s_axil_wready_unit & axil_open;
  assign s_axil_bvalid  = s_axil_bvalid_unit & axil_open;
  assign s_axil_arready = s_axil_arready_unit & axil_open;
  assign s_axil_rvalid  = s_axil_rvalid_unit & axil_open;
  assign irq            = irq_unit & axil_open;

  // Input stream
  wire s_axis_tvalid_unit = s_axis_tvalid & input_open;
  wire s_axis_tready_unit;

  assign s_axis_tready = s_axis_tready_unit & input_open;

  // Output stream
  wire m_axis_tvalid_unit;
  wire m_axis_tready_unit = m_axis_tready & output_open;

  assign m_axis_tvalid = m_axis_tvalid_unit & output_open;

  // Beam stream
  wire m_axis_beam_tvalid_unit;
  wire m_axis_beam_tready_unit = m_axis_beam_tready & beam_open;

  assign m_axis_beam_tvalid = m_axis_beam_tvalid_unit & beam_open;

  // Memory port
  wire m_axi_awvalid_unit;
  wire m_axi_awready_unit = m_axi_awready & memory_open;
  wire m_axi_wvalid_unit;
  wire m_axi_wready_unit = m_axi_wready & memory_open;
  wire m_axi_bvalid_unit = m_axi_bvalid & memory_open;
  wire m_axi_bready_unit;
  wire m_axi_arvalid_unit;
  wire m_axi_arready_unit = m_axi_arready & memory_open;
  wire m_axi_rvalid_unit = m_axi_rvalid & memory_open;
  wire m_axi_rready_unit;

  assign m_axi_awvalid = m_axi_awvalid_unit & memory_open;
  assign m_axi_wvalid  = m_axi_wvalid_unit & memory_open;
  assign m_axi_bready  = m_axi_bready_unit & memory_open;
  assign m_axi_arvalid = m_axi_arvalid_unit & memory_open;
  assign m_axi_rready  = m_axi_rready_unit & memory_open;

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  // Control and static configuration
  wire                                      run_start;
  wire                                      run_stop;
  wire                                      csr_running;
  wire                                      commit;
  wire                                      commit_pending;
  wire                                      commit_done;
  wire [                     `HX_CFG_W-1:0] cfg_shadow;
  wire [                       NUM_ANT-1:0] ant_enable_shadow;
  wire [                     `HX_CFG_W-1:0] cfg_active;
  wire [                       NUM_ANT-1:0] ant_enable_active;
  wire [               `HX_SUB_MASKS_W-1:0] sub_blocks_shadow;
  wire [           `HX_SUB_INTERVALS_W-1:0] sub_intervals_shadow;
  wire [                   `HX_NUM_SUB-1:0] commit_subs;
  wire [               `HX_SUB_MASKS_W-1:0] sub_blocks_active;
  wire [           `HX_SUB_INTERVALS_W-1:0] sub_intervals_active;
  wire [                   `HX_NUM_SUB-1:0] sk_enable_shadow;
  wire [              `HX_SK_WINDOWS_W-1:0] sk_windows_shadow;
  wire [                   `HX_NUM_SUB-1:0] sk_enable_active;
  wire [              `HX_SK_WINDOWS_W-1:0] sk_windows_active;
  wire                                      sk_flag;
  wire [                     `HX_ANT_W-1:0] sk_flag_ant;
  wire [                `HX_AXI_ADDR_W-1:0] region0_base;
  wire [                `HX_AXI_ADDR_W-1:0] region1_base;
  wire [                              31:0] close_timeout;
  wire [                               7:0] ahead_limit;
  wire [                               6:0] quorum;
  wire                                      stop_done;
  wire                                      sweep_busy;
  wire [             2*`HX_NUM_RECORDS-1:0] record_state;
  wire [                `HX_NUM_EVENTS-1:0] events;
  wire [                       NUM_ENG-1:0] engine_busy;
  wire                                      ingest_running;

  // Test pattern source
  wire                                      tpg_enable;
  wire                                      tpg_pattern;
  wire                                      tpg_width;
  wire [             `HX_GROUP_COUNT_W-1:0] tpg_groups;
  wire [                              31:0] tpg_period;
  wire [                              31:0] tpg_seed;
  wire [                       `HX_T_W-1:0] tpg_t0;
  wire [                       NUM_ANT-1:0] tpg_ant;
  wire                                      ext_discarded;
  wire [                    `HX_AXIS_W-1:0] in_tdata;
  wire [               `HX_AXIS_KEEP_W-1:0] in_tkeep;
  wire                                      in_tlast;
  wire                                      in_tvalid;
  wire                                      in_tready;

  // Ingest to frame buffer
  wire                                      buf_fill_start;
  wire [                    `HX_SLOT_W-1:0] buf_fill_start_slot;
  wire                                      buf_fill_start_pair;
  wire [                    `HX_SLOT_W-1:0] buf_fill_start_slot2;
  wire                                      buf_fill_done;
  wire [                    `HX_SLOT_W-1:0] buf_fill_done_slot;
  wire                                      buf_fill_done_pair;
  wire [                    `HX_SLOT_W-1:0] buf_fill_done_slot2;
  wire                                      buf_wr_valid;
  wire [                    `HX_SLOT_W-1:0] buf_wr_slot;
  wire [                     `HX_ANT_W-1:0] buf_wr_ant;
  wire [                      `HX_CH_W-1:0] buf_wr_ch;
  wire [                   `HX_CHUNK_W-2:0] buf_wr_pair;
  wire [                    `HX_AXIS_W-1:0] buf_wr_data;
  wire [                 `HX_NUM_SLOTS-1:0] buf_slot_free;
  wire [`HX_NUM_SLOTS*`HX_SLOT_STATE_W-1:0] slot_state;
  wire                                      slot_ready_valid;
  wire [                    `HX_SLOT_W-1:0] slot_ready_head;
  wire                                      slot_ready_pair;
  wire [                    `HX_SLOT_W-1:0] slot_ready_head2;
  wire                                      slot_access_error;
  wire [                       `HX_T_W-1:0] commit_tc;

  // Walsh demodulation and timed commits
  wire [                   `HX_WALSH_W-1:0] walsh_shadow;
  wire [     `HX_WALSH_INDEX_W*NUM_ANT-1:0] walsh_index_shadow;
  wire [                   `HX_WALSH_W-1:0] walsh_active;
  wire [     `HX_WALSH_INDEX_W*NUM_ANT-1:0] walsh_index_active;
  wire                                      commit_timed;
  wire [                       `HX_T_W-1:0] commit_time;
  wire                                      commit_ack;
  wire                                      commit_late;
  wire                                      index_wr_valid;
  wire [                    `HX_SLOT_W-1:0] index_wr_slot;
  wire [     `HX_WALSH_INDEX_W*NUM_ANT-1:0] index_wr_data;
  wire                                      index_rd_valid;
  wire [                    `HX_SLOT_W-1:0] index_rd_slot;
  wire [     `HX_WALSH_INDEX_W*NUM_ANT-1:0] index_rd_data;

  // Beam configuration, weight window and events
  wire [                    `HX_BEAM_W-1:0] beam_shadow;
  wire [                    `HX_BEAM_W-1:0] beam_active;
  wire [                `HX_BEAM_BANKS-1:0] bank_frames;
  wire                                      win_valid;
  wire                                      win_write;
  wire                                      win_bank;
  wire [                `HX_BEAM_IDX_W-1:0] win_beam;
  wire [                     `HX_ANT_W-1:0] win_ant;
  wire                                      win_word;
  wire [               `HX_AXIL_DATA_W-1:0] win_wdata;
  wire                                      win_done;
  wire [               `HX_AXIL_DATA_W-1:0] win_rdata;
  wire                                      beam_packet;
  wire                                      beam_dropped;
  wire [          `HX_BEAM_SAT_COUNT_W-1:0] beam_sat_count;

  // Frame tokens
  wire                                      tok_valid;
  wire                                      tok_ready;
  wire                                      tok_stop;
  wire [                       `HX_T_W-1:0] tok_t;
  wire [                   `HX_GROUP_W-1:0] tok_group;
  wire [                    `HX_SLOT_W-1:0] tok_slot;
  wire [                    `HX_SLOT_W-1:0] tok_slot2;
  wire [                       NUM_ANT-1:0] tok_mask;
  wire [                     `HX_CFG_W-1:0] tok_cfg;
  wire [               `HX_SUB_MASKS_W-1:0] tok_blocks;
  wire [           `HX_SUB_INTERVALS_W-1:0] tok_intervals;
  wire [                   `HX_NUM_SUB-1:0] tok_epochs;
  wire [                   `HX_WALSH_W-1:0] tok_walsh;
  wire [                    `HX_BEAM_W-1:0] tok_beam;

  // Frame commands
  wire                                      frm_valid;
  wire                                      frm_ready;
  wire [                    `HX_SLOT_W-1:0] frm_slot;
  wire [                    `HX_SLOT_W-1:0] frm_slot2;
  wire [                   `HX_GROUP_W-1:0] frm_group;
  wire [                       NUM_ANT-1:0] frm_mask;
  wire [                     `HX_CFG_W-1:0] frm_cfg;
  wire [               `HX_SUB_MASKS_W-1:0] frm_blocks;
  wire [                   `HX_NUM_SUB-1:0] frm_halves;
  wire [                   `HX_NUM_SUB-1:0] frm_firsts;
  wire [                       `HX_T_W-1:0] frm_t;
  wire [                   `HX_WALSH_W-1:0] frm_walsh;
  wire [                    `HX_BEAM_W-1:0] frm_beam;

  // Frame buffer compute port
  wire                                      acquire;
  wire [                    `HX_SLOT_W-1:0] acquire_slot;
  wire                                      acquire_pair;
  wire [                    `HX_SLOT_W-1:0] acquire_slot2;
  wire                                      acquire_beam;
  wire                                      release_valid;
  wire [                    `HX_SLOT_W-1:0] release_slot;
  wire                                      release_pair;
  wire [                    `HX_SLOT_W-1:0] release_slot2;
  wire                                      rd_valid;
  wire [                    `HX_SLOT_W-1:0] rd_slot;
  wire [                     `HX_ANT_W-3:0] rd_quad;
  wire [                      `HX_CH_W-1:0] rd_ch;
  wire [                   `HX_CHUNK_W-1:0] rd_chunk;
  wire                                      rd_final;
  wire                                      rd_pair;
  wire [                    `HX_SLOT_W-1:0] rd_partner;
  wire [`HX_READ_ANTS*`HX_FTBUF_WORD_W-1:0] rd_data;
  wire                                      rd_data_valid;

  // Beam hand-off and read port
  wire                                      beam_frm_valid;
  wire [                    `HX_SLOT_W-1:0] beam_frm_slot;
  wire [                    `HX_SLOT_W-1:0] beam_frm_slot2;
  wire [                       `HX_T_W-1:0] beam_frm_t;
  wire [                   `HX_GROUP_W-1:0] beam_frm_group;
  wire [                       NUM_ANT-1:0] beam_frm_mask;
  wire                                      beam_frm_width;
  wire [                   `HX_WALSH_W-1:0] beam_frm_walsh;
  wire [                    `HX_BEAM_W-1:0] beam_frm_beam;
  wire [                               1:0] beam_rd_req;
  wire [                    `HX_SLOT_W-1:0] beam_rd_slot;
  wire [                      `HX_CH_W-1:0] beam_rd_ch;
  wire [                   `HX_CHUNK_W-2:0] beam_rd_pair;
  wire [                     `HX_ANT_W-1:0] beam_rd_ant0;
  wire [                     `HX_ANT_W-1:0] beam_rd_ant1;
  wire                                      beam_rd_prefer;
  wire [                               1:0] beam_rd_grant;
  wire [              `HX_FTBUF_WORD_W-1:0] beam_rd_data;
  wire                                      beam_rd_data_valid;
  wire                                      beam_index_rd_valid;
  wire [                    `HX_SLOT_W-1:0] beam_index_rd_slot;
  wire [     `HX_WALSH_INDEX_W*NUM_ANT-1:0] beam_index_rd_data;
  wire                                      beam_done_valid;
  wire [                    `HX_SLOT_W-1:0] beam_done_slot;
  wire                                      beam_done_pair;
  wire [                    `HX_SLOT_W-1:0] beam_done_slot2;
  wire [                 `HX_NUM_SLOTS-1:0] slot_owed;

  // Scheduler to operand network
  wire                                      chunk_valid;
  wire                                      chunk_ready;
  wire [                    `HX_SLOT_W-1:0] chunk_slot;
  wire [                      `HX_CH_W-1:0] chunk_ch;
  wire [                   `HX_CHUNK_W-1:0] chunk_index;
  wire                                      chunk_first;
  wire                                      chunk_last;
  wire                                      chunk_final;
  wire                                      chunk_hold;
  wire [                  `HX_CHUNK8_W-1:0] chunk_hold_time;
  wire                                      chunk_mode;
  wire                                      chunk_width;
  wire [                    `HX_SLOT_W-1:0] chunk_partner;
  wire [                   `HX_SHIFT_W-1:0] chunk_shift;
  wire [                       NUM_ANT-1:0] chunk_mask;
  wire [                       NUM_ENG-1:0] chunk_active;
  wire [              NUM_ENG*SELECT_W-1:0] chunk_row_select;
  wire [              NUM_ENG*SELECT_W-1:0] chunk_col_select;
  wire [            NUM_ENG*`HX_UTAG_W-1:0] chunk_tag;
  wire                                      chunk_start;
  wire [                   `HX_WALSH_W-1:0] chunk_walsh;
  wire [                       NUM_ENG-1:0] head_open;
  wire [                       NUM_ENG-1:0] head_reserve;
  wire [                       NUM_ENG-1:0] lane_sample;
  wire                                      lane_last;

  // Engine inputs
  wire [        NUM_ENG*`HX_NUM_STAGES-1:0] stage_en;
  wire [               NUM_ENG*LANES_W-1:0] row_re;
  wire [               NUM_ENG*LANES_W-1:0] row_im;
  wire [               NUM_ENG*LANES_W-1:0] col_re;
  wire [               NUM_ENG*LANES_W-1:0] col_im;
  wire [          NUM_ENG*`HX_TILE_DIM-1:0] row_valid;
  wire [          NUM_ENG*`HX_TILE_DIM-1:0] col_valid;
  wire [            NUM_ENG*`HX_UTAG_W-1:0] lane_tag;
  wire                                      lane_first_pass;
  wire                                      lane_last_pass;
  wire [                   `HX_SHIFT_W-1:0] lane_shift;
  wire [                       NUM_ENG-1:0] drain_tail;
  wire [                       NUM_ENG-1:0] drain_room;
  wire [                       NUM_ENG-1:0] drain_reserve;
  wire [                       NUM_ENG-1:0] frame_skip;
  wire [                     2*NUM_ENG-1:0] frame_skip_units;

  // Engine drains
  wire [                       NUM_ENG-1:0] drain_valid;
  wire [                       NUM_ENG-1:0] drain_ready;
  wire [             NUM_ENG*`HX_LTA_W-1:0] drain_re;
  wire [             NUM_ENG*`HX_LTA_W-1:0] drain_im;
  wire [        NUM_ENG*`HX_CELL_IDX_W-1:0] drain_cell;
  wire [            NUM_ENG*`HX_UTAG_W-1:0] drain_tag;
  wire [                       NUM_ENG-1:0] drain_last;

  // Accumulator to integration control and readout
  wire                                      frame_done;
  wire                                      sat_event;
  wire                                      sat_region;
  wire [                     `HX_SUB_W-1:0] sat_sub;
  wire [                   `HX_GROUP_W-1:0] sat_group;
  wire                                      ro_rd_valid;
  wire                                      ro_rd_ready;
  wire [                `HX_AXI_ADDR_W-1:0] ro_rd_addr;
  wire [                               7:0] ro_rd_len;
  wire                                      ro_data_valid;
  wire [                `HX_AXI_DATA_W-1:0] ro_data;
  wire                                      ro_data_last;
  wire                                      ro_data_error;
  wire                                      err_valid;
  wire                                      err_region;
  wire [                     `HX_SUB_W-1:0] err_sub;
  wire [                               2:0] mem_errors;
  wire                                      lta_idle;

  // Integration control, weights and readout
  wire                                      update_valid;
  wire                                      update_ready;
  wire [                   `HX_GROUP_W-1:0] update_group;
  wire [                       NUM_ANT-1:0] update_mask;
  wire [               `HX_SUB_MASKS_W-1:0] update_blocks;
  wire [                   `HX_NUM_SUB-1:0] update_regions;
  wire                                      wgt_update_busy;
  wire                                      wgt_read_busy;
  wire                                      wgt_sweep_busy;
  wire                                      record_valid;
  wire                                      record_ready;
  wire [                     `HX_SUB_W-1:0] record_sub;
  wire                                      record_region;
  wire [                       `HX_T_W-1:0] record_index;
  wire [                     `HX_CFG_W-1:0] record_cfg;
  wire [                `HX_MAX_BLOCKS-1:0] record_blocks;
  wire                                      record_error;
  wire [                   `HX_WALSH_W-1:0] record_walsh;
  wire                                      record_done;
  wire                                      info_valid;
  wire                                      info_ready;
  wire [                     `HX_SUB_W-1:0] info_sub;
  wire                                      info_region;
  wire [                   `HX_GROUP_W-1:0] info_group;
  wire                                      info_clear;
  wire [             `HX_FRAME_COUNT_W-1:0] info_frames;
  wire                                      info_saturated;
  wire                                      weight_read_valid;
  wire                                      weight_read_ready;
  wire                                      weight_read_region;
  wire [                   `HX_GROUP_W-1:0] weight_read_group;
  wire [                `HX_MAX_BLOCKS-1:0] weight_read_blocks;
  wire                                      weight_valid;
  wire                                      weight_ready;
  wire [                    `HX_AXIS_W-1:0] weight_data;
  wire                                      weight_last;
  wire                                      token_held;
  wire                                      integration_sent;
  wire [                     `HX_SUB_W-1:0] integration_sent_sub;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  hx_csr #(
      .NUM_ANT(NUM_ANT),
      .NUM_ENG(NUM_ENG)
  ) csr (
      .clk                 (clk),
      .rst                 (csr_rst),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_awvalid      (s_axil_awvalid_unit),
      .s_axil_awready      (s_axil_awready_unit),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid_unit),
      .s_axil_wready       (s_axil_wready_unit),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid_unit),
      .s_axil_bready       (s_axil_bready_unit),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_arvalid      (s_axil_arvalid_unit),
      .s_axil_arready      (s_axil_arready_unit),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid_unit),
      .s_axil_rready       (s_axil_rready_unit),
      .irq                 (irq_unit),
      .run_start           (run_start),
      .run_stop            (run_stop),
      .running             (csr_running),
      .commit              (commit),
      .cfg_shadow          (cfg_shadow),
      .ant_enable_shadow   (ant_enable_shadow),
      .commit_pending      (commit_pending),
      .commit_done         (commit_done),
      .cfg_active          (cfg_active),
      .ant_enable_active   (ant_enable_active),
      .sub_blocks_shadow   (sub_blocks_shadow),
      .sub_intervals_shadow(sub_intervals_shadow),
      .commit_subs         (commit_subs),
      .sub_blocks_active   (sub_blocks_active),
      .sub_intervals_active(sub_intervals_active),
      .sk_enable_shadow    (sk_enable_shadow),
      .sk_windows_shadow   (sk_windows_shadow),
      .sk_enable_active    (sk_enable_active),
      .sk_windows_active   (sk_windows_active),
      .sk_flag             (sk_flag),
      .sk_flag_ant         (sk_flag_ant),
      .walsh_shadow        (walsh_shadow),
      .walsh_index_shadow  (walsh_index_shadow),
      .walsh_active        (walsh_active),
      .walsh_index_active  (walsh_index_active),
      .commit_timed        (commit_timed),
      .commit_time         (commit_time),
      .commit_ack          (commit_ack),
      .commit_late         (commit_late),
      .commit_tc           (commit_tc),
      .beam_shadow         (beam_shadow),
      .beam_active         (beam_active),
      .bank_frames         (bank_frames),
      .win_valid           (win_valid),
      .win_write           (win_write),
      .win_bank            (win_bank),
      .win_beam            (win_beam),
      .win_ant             (win_ant),
      .win_word            (win_word),
      .win_wdata           (win_wdata),
      .win_done            (win_done),
      .win_rdata           (win_rdata),
      .beam_sat_count      (beam_sat_count),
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
      .sweep_busy          (sweep_busy),
      .record_state        (record_state),
      .integration_sent_sub(integration_sent_sub),
      .events              (events),
      .engine_busy         (engine_busy)
  );

  // --------------------------------------------------------------------------
  // Input path
  // --------------------------------------------------------------------------
  hx_tpg #(
      .NUM_ANT(NUM_ANT)
  ) tpg (
      .clk               (clk),
      .rst               (tpg_rst),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tkeep      (s_axis_tkeep),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tvalid     (s_axis_tvalid_unit),
      .s_axis_tready     (s_axis_tready_unit),
      .m_axis_tdata      (in_tdata),
      .m_axis_tkeep      (in_tkeep),
      .m_axis_tlast      (in_tlast),
      .m_axis_tvalid     (in_tvalid),
      .m_axis_tready     (in_tready),
      .tpg_enable        (tpg_enable),
      .tpg_pattern       (tpg_pattern),
      .tpg_width         (tpg_width),
      .tpg_groups        (tpg_groups),
      .tpg_period        (tpg_period),
      .tpg_seed          (tpg_seed),
      .tpg_t0            (tpg_t0),
      .tpg_ant           (tpg_ant),
      .walsh_shadow      (walsh_shadow),
      .walsh_index_shadow(walsh_index_shadow),
      .running           (csr_running),
      .ext_discarded     (ext_discarded)
  );

  hx_ingest #(
      .NUM_ANT(NUM_ANT)
  ) ingest (
      .clk                 (clk),
      .rst                 (ingest_rst),
      .s_axis_tdata        (in_tdata),
      .s_axis_tkeep        (in_tkeep),
      .s_axis_tlast        (in_tlast),
      .s_axis_tvalid       (in_tvalid),
      .s_axis_tready       (in_tready),
      .run_start           (run_start),
      .run_stop            (run_stop),
      .commit              (commit),
      .cfg_shadow          (cfg_shadow),
      .ant_enable_shadow   (ant_enable_shadow),
      .close_timeout       (close_timeout),
      .ahead_limit         (ahead_limit),
      .quorum              (quorum),
      .running             (ingest_running),
      .commit_pending      (commit_pending),
      .commit_done         (commit_done),
      .cfg_active          (cfg_active),
      .ant_enable_active   (ant_enable_active),
      .sub_blocks_shadow   (sub_blocks_shadow),
      .sub_intervals_shadow(sub_intervals_shadow),
      .commit_subs         (commit_subs),
      .sub_blocks_active   (sub_blocks_active),
      .sub_intervals_active(sub_intervals_active),
      .sk_enable_shadow    (sk_enable_shadow),
      .sk_windows_shadow   (sk_windows_shadow),
      .sk_enable_active    (sk_enable_active),
      .sk_windows_active   (sk_windows_active),
      .commit_tc           (commit_tc),
      .walsh_shadow        (walsh_shadow),
      .walsh_index_shadow  (walsh_index_shadow),
      .walsh_active        (walsh_active),
      .walsh_index_active  (walsh_index_active),
      .commit_timed        (commit_timed),
      .commit_time         (commit_time),
      .commit_ack          (commit_ack),
      .commit_late         (commit_late),
      .beam_shadow         (beam_shadow),
      .beam_active         (beam_active),
      .bank_frames         (bank_frames),
      .index_wr_valid      (index_wr_valid),
      .index_wr_slot       (index_wr_slot),
      .index_wr_data       (index_wr_data),
      .sk_flag             (sk_flag),
      .sk_flag_ant         (sk_flag_ant),
      .buf_fill_start      (buf_fill_start),
      .buf_fill_start_slot (buf_fill_start_slot),
      .buf_fill_start_pair (buf_fill_start_pair),
      .buf_fill_start_slot2(buf_fill_start_slot2),
      .buf_fill_done       (buf_fill_done),
      .buf_fill_done_slot  (buf_fill_done_slot),
      .buf_fill_done_pair  (buf_fill_done_pair),
      .buf_fill_done_slot2 (buf_fill_done_slot2),
      .buf_wr_valid        (buf_wr_valid),
      .buf_wr_slot         (buf_wr_slot),
      .buf_wr_ant          (buf_wr_ant),
      .buf_wr_ch           (buf_wr_ch),
      .buf_wr_pair         (buf_wr_pair),
      .buf_wr_data         (buf_wr_data),
      .buf_slot_free       (buf_slot_free),
      .m_tok_valid         (tok_valid),
      .m_tok_ready         (tok_ready),
      .m_tok_stop          (tok_stop),
      .m_tok_t             (tok_t),
      .m_tok_group         (tok_group),
      .m_tok_slot          (tok_slot),
      .m_tok_slot2         (tok_slot2),
      .m_tok_mask          (tok_mask),
      .m_tok_cfg           (tok_cfg),
      .m_tok_blocks        (tok_blocks),
      .m_tok_intervals     (tok_intervals),
      .m_tok_epochs        (tok_epochs),
      .m_tok_walsh         (tok_walsh),
      .m_tok_beam          (tok_beam),
      .events              (events[`HX_EV_FRAME_INCOMPLETE:0])
  );

  hx_ftbuf #(
      .NUM_ANT(NUM_ANT)
  ) ftbuf (
      .clk                (clk),
      .rst                (ftbuf_rst),
      .fill_start         (buf_fill_start),
      .fill_start_slot    (buf_fill_start_slot),
      .fill_start_pair    (buf_fill_start_pair),
      .fill_start_slot2   (buf_fill_start_slot2),
      .fill_done          (buf_fill_done),
      .fill_done_slot     (buf_fill_done_slot),
      .fill_done_pair     (buf_fill_done_pair),
      .fill_done_slot2    (buf_fill_done_slot2),
      .wr_valid           (buf_wr_valid),
      .wr_slot            (buf_wr_slot),
      .wr_ant             (buf_wr_ant),
      .wr_ch              (buf_wr_ch),
      .wr_pair            (buf_wr_pair),
      .wr_data            (buf_wr_data),
      .slot_free          (buf_slot_free),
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
      .slot_state         (slot_state),
      .ready_valid        (slot_ready_valid),
      .ready_head         (slot_ready_head),
      .ready_pair         (slot_ready_pair),
      .ready_head2        (slot_ready_head2),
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
      .access_error       (slot_access_error)
  );

  // --------------------------------------------------------------------------
  // Integration control
  // --------------------------------------------------------------------------
  hx_dump #(
      .NUM_ANT(NUM_ANT)
  ) dump (
      .clk             (clk),
      .rst             (dump_rst),
      .s_tok_valid     (tok_valid),
      .s_tok_ready     (tok_ready),
      .s_tok_stop      (tok_stop),
      .s_tok_t         (tok_t),
      .s_tok_group     (tok_group),
      .s_tok_slot      (tok_slot),
      .s_tok_slot2     (tok_slot2),
      .s_tok_mask      (tok_mask),
      .s_tok_cfg       (tok_cfg),
      .s_tok_blocks    (tok_blocks),
      .s_tok_intervals (tok_intervals),
      .s_tok_epochs    (tok_epochs),
      .s_tok_walsh     (tok_walsh),
      .s_tok_beam      (tok_beam),
      .m_frm_valid     (frm_valid),
      .m_frm_ready     (frm_ready),
      .m_frm_slot      (frm_slot),
      .m_frm_slot2     (frm_slot2),
      .m_frm_group     (frm_group),
      .m_frm_mask      (frm_mask),
      .m_frm_cfg       (frm_cfg),
      .m_frm_blocks    (frm_blocks),
      .m_frm_halves    (frm_halves),
      .m_frm_firsts    (frm_firsts),
      .m_frm_t         (frm_t),
      .m_frm_walsh     (frm_walsh),
      .m_frm_beam      (frm_beam),
      .frame_done      (frame_done),
      .sat_event       (sat_event),
      .sat_region      (sat_region),
      .sat_sub         (sat_sub),
      .sat_group       (sat_group),
      .err_valid       (err_valid),
      .err_region      (err_region),
      .err_sub         (err_sub),
      .m_update_valid  (update_valid),
      .m_update_ready  (update_ready),
      .m_update_group  (update_group),
      .m_update_mask   (update_mask),
      .m_update_blocks (update_blocks),
      .m_update_regions(update_regions),
      .wgt_update_busy (wgt_update_busy),
      .wgt_sweep_busy  (wgt_sweep_busy),
      .m_record_valid  (record_valid),
      .m_record_ready  (record_ready),
      .m_record_sub    (record_sub),
      .m_record_region (record_region),
      .m_record_index  (record_index),
      .m_record_cfg    (record_cfg),
      .m_record_blocks (record_blocks),
      .m_record_error  (record_error),
      .m_record_walsh  (record_walsh),
      .record_done     (record_done),
      .s_info_valid    (info_valid),
      .s_info_ready    (info_ready),
      .s_info_sub      (info_sub),
      .s_info_region   (info_region),
      .s_info_group    (info_group),
      .s_info_clear    (info_clear),
      .info_frames     (info_frames),
      .info_saturated  (info_saturated),
      .stop_done       (stop_done),
      .sweep_busy      (sweep_busy),
      .record_state    (record_state),
      .token_held      (token_held)
  );

  hx_wgt #(
      .NUM_ANT(NUM_ANT)
  ) wgt (
      .clk             (clk),
      .rst             (wgt_rst),
      .s_update_valid  (update_valid),
      .s_update_ready  (update_ready),
      .s_update_group  (update_group),
      .s_update_mask   (update_mask),
      .s_update_blocks (update_blocks),
      .s_update_regions(update_regions),
      .s_read_valid    (weight_read_valid),
      .s_read_ready    (weight_read_ready),
      .s_read_region   (weight_read_region),
      .s_read_group    (weight_read_group),
      .s_read_blocks   (weight_read_blocks),
      .m_weight_valid  (weight_valid),
      .m_weight_ready  (weight_ready),
      .m_weight_data   (weight_data),
      .m_weight_last   (weight_last),
      .update_busy     (wgt_update_busy),
      .read_busy       (wgt_read_busy),
      .sweep_busy      (wgt_sweep_busy)
  );

  // --------------------------------------------------------------------------
  // Compute path
  // --------------------------------------------------------------------------
  hx_tsched #(
      .NUM_ANT(NUM_ANT),
      .NUM_ENG(NUM_ENG)
  ) tsched (
      .clk               (clk),
      .rst               (tsched_rst),
      .s_frm_valid       (frm_valid),
      .s_frm_ready       (frm_ready),
      .s_frm_slot        (frm_slot),
      .s_frm_slot2       (frm_slot2),
      .s_frm_group       (frm_group),
      .s_frm_mask        (frm_mask),
      .s_frm_cfg         (frm_cfg),
      .s_frm_blocks      (frm_blocks),
      .s_frm_halves      (frm_halves),
      .s_frm_firsts      (frm_firsts),
      .s_frm_t           (frm_t),
      .s_frm_walsh       (frm_walsh),
      .s_frm_beam        (frm_beam),
      .acquire           (acquire),
      .acquire_slot      (acquire_slot),
      .acquire_pair      (acquire_pair),
      .acquire_slot2     (acquire_slot2),
      .acquire_beam      (acquire_beam),
      .beam_frm_valid    (beam_frm_valid),
      .beam_frm_slot     (beam_frm_slot),
      .beam_frm_slot2    (beam_frm_slot2),
      .beam_frm_t        (beam_frm_t),
      .beam_frm_group    (beam_frm_group),
      .beam_frm_mask     (beam_frm_mask),
      .beam_frm_width    (beam_frm_width),
      .beam_frm_walsh    (beam_frm_walsh),
      .beam_frm_beam     (beam_frm_beam),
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
      .engine_busy       (engine_busy)
  );

  hx_opnet #(
      .NUM_ANT(NUM_ANT),
      .NUM_ENG(NUM_ENG)
  ) opnet (
      .clk               (clk),
      .rst               (opnet_rst),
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
      .tag               (lane_tag),
      .first             (lane_first_pass),
      .last              (lane_last_pass),
      .shift             (lane_shift)
  );

  genvar e;
  generate
    for (e = 0; e < NUM_ENG; e = e + 1) begin : g_engine
      hx_tile engine (
          .clk          (clk),
          .rst          (engine_rst[e]),
          .stage_en     (stage_en[e*`HX_NUM_STAGES+:`HX_NUM_STAGES]),
          .s_row_re     (row_re[e*LANES_W+:LANES_W]),
          .s_row_im     (row_im[e*LANES_W+:LANES_W]),
          .s_col_re     (col_re[e*LANES_W+:LANES_W]),
          .s_col_im     (col_im[e*LANES_W+:LANES_W]),
          .s_row_valid  (row_valid[e*`HX_TILE_DIM+:`HX_TILE_DIM]),
          .s_col_valid  (col_valid[e*`HX_TILE_DIM+:`HX_TILE_DIM]),
          .s_first      (lane_first_pass),
          .s_last       (lane_last_pass),
          .s_shift      (lane_shift),
          .s_tag        (lane_tag[e*`HX_UTAG_W+:`HX_UTAG_W]),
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
  // Long-term accumulator
  // --------------------------------------------------------------------------
  hx_lta #(
      .NUM_ENG(NUM_ENG)
  ) lta (
      .clk             (clk),
      .rst             (lta_rst),
      .s_drain_valid   (drain_valid),
      .s_drain_ready   (drain_ready),
      .s_drain_re      (drain_re),
      .s_drain_im      (drain_im),
      .s_drain_cell    (drain_cell),
      .s_drain_tag     (drain_tag),
      .s_drain_last    (drain_last),
      .drain_reserve   (drain_reserve),
      .drain_room      (drain_room),
      .frame_skip      (frame_skip),
      .frame_skip_units(frame_skip_units),
      .region0_base    (region0_base),
      .region1_base    (region1_base),
      .frame_done      (frame_done),
      .sat_event       (sat_event),
      .sat_region      (sat_region),
      .sat_sub         (sat_sub),
      .sat_group       (sat_group),
      .s_rd_valid      (ro_rd_valid),
      .s_rd_ready      (ro_rd_ready),
      .s_rd_addr       (ro_rd_addr),
      .s_rd_len        (ro_rd_len),
      .m_rd_valid      (ro_data_valid),
      .m_rd_data       (ro_data),
      .m_rd_last       (ro_data_last),
      .m_rd_error      (ro_data_error),
      .err_valid       (err_valid),
      .err_region      (err_region),
      .err_sub         (err_sub),
      .mem_errors      (mem_errors),
      .idle            (lta_idle),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid_unit),
      .m_axi_awready   (m_axi_awready_unit),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid_unit),
      .m_axi_wready    (m_axi_wready_unit),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid_unit),
      .m_axi_bready    (m_axi_bready_unit),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid_unit),
      .m_axi_arready   (m_axi_arready_unit),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid_unit),
      .m_axi_rready    (m_axi_rready_unit)
  );

  // --------------------------------------------------------------------------
  // Readout
  // --------------------------------------------------------------------------
  hx_readout #(
      .NUM_ANT(NUM_ANT)
  ) readout (
      .clk                 (clk),
      .rst                 (readout_rst),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tkeep        (m_axis_tkeep),
      .m_axis_tlast        (m_axis_tlast),
      .m_axis_tvalid       (m_axis_tvalid_unit),
      .m_axis_tready       (m_axis_tready_unit),
      .m_rd_valid          (ro_rd_valid),
      .m_rd_ready          (ro_rd_ready),
      .m_rd_addr           (ro_rd_addr),
      .m_rd_len            (ro_rd_len),
      .s_rd_valid          (ro_data_valid),
      .s_rd_data           (ro_data),
      .s_rd_last           (ro_data_last),
      .s_rd_error          (ro_data_error),
      .region0_base        (region0_base),
      .region1_base        (region1_base),
      .s_record_valid      (record_valid),
      .s_record_ready      (record_ready),
      .s_record_sub        (record_sub),
      .s_record_region     (record_region),
      .s_record_index      (record_index),
      .s_record_cfg        (record_cfg),
      .s_record_blocks     (record_blocks),
      .s_record_error      (record_error),
      .s_record_walsh      (record_walsh),
      .record_done         (record_done),
      .m_info_valid        (info_valid),
      .m_info_ready        (info_ready),
      .m_info_sub          (info_sub),
      .m_info_region       (info_region),
      .m_info_group        (info_group),
      .m_info_clear        (info_clear),
      .info_frames         (info_frames),
      .info_saturated      (info_saturated),
      .m_read_valid        (weight_read_valid),
      .m_read_ready        (weight_read_ready),
      .m_read_region       (weight_read_region),
      .m_read_group        (weight_read_group),
      .m_read_blocks       (weight_read_blocks),
      .s_weight_valid      (weight_valid),
      .s_weight_ready      (weight_ready),
      .s_weight_data       (weight_data),
      .s_weight_last       (weight_last),
      .weight_read_busy    (wgt_read_busy),
      .integration_sent    (integration_sent),
      .integration_sent_sub(integration_sent_sub)
  );

  // --------------------------------------------------------------------------
  // Tied-array beams
  // --------------------------------------------------------------------------
  hx_beam #(
      .NUM_ANT(NUM_ANT),
      .BEAMS  (`HX_NUM_BEAMS)
  ) beam (
      .clk                (clk),
      .rst                (beam_rst),
      .beam_frm_valid     (beam_frm_valid),
      .beam_frm_slot      (beam_frm_slot),
      .beam_frm_slot2     (beam_frm_slot2),
      .beam_frm_t         (beam_frm_t),
      .beam_frm_group     (beam_frm_group),
      .beam_frm_mask      (beam_frm_mask),
      .beam_frm_width     (beam_frm_width),
      .beam_frm_walsh     (beam_frm_walsh),
      .beam_frm_beam      (beam_frm_beam),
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
      .win_valid          (win_valid),
      .win_write          (win_write),
      .win_bank           (win_bank),
      .win_beam           (win_beam),
      .win_ant            (win_ant),
      .win_word           (win_word),
      .win_wdata          (win_wdata),
      .win_done           (win_done),
      .win_rdata          (win_rdata),
      .m_axis_beam_tdata  (m_axis_beam_tdata),
      .m_axis_beam_tkeep  (m_axis_beam_tkeep),
      .m_axis_beam_tlast  (m_axis_beam_tlast),
      .m_axis_beam_tvalid (m_axis_beam_tvalid_unit),
      .m_axis_beam_tready (m_axis_beam_tready_unit),
      .beam_packet        (beam_packet),
      .beam_dropped       (beam_dropped),
      .beam_sat_count     (beam_sat_count)
  );

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  assign events[`HX_EV_SATURATION]       = sat_event;
  assign events[`HX_EV_INTEGRATION_SENT] = integration_sent;
  assign events[`HX_EV_TOKEN_HELD]       = token_held;
  assign events[`HX_EV_EXT_DISCARDED]    = ext_discarded;
  assign events[`HX_EV_MEM_WRITE_ERROR]  = mem_errors[0];
  assign events[`HX_EV_MEM_RMW_ERROR]    = mem_errors[1];
  assign events[`HX_EV_MEM_READ_ERROR]   = mem_errors[2];
  assign events[`HX_EV_COMMIT_REFUSED]   = 1'b0;
  assign events[`HX_EV_SK_FLAGGED]       = sk_flag;
  assign events[`HX_EV_BEAM_PACKET]      = beam_packet;
  assign events[`HX_EV_BEAM_DROPPED]     = beam_dropped;

  // hx_csr counts saturated components and refused window writes itself
  assign events[`HX_EV_BEAM_SATURATED]   = 1'b0;
  assign events[`HX_EV_WINDOW_REFUSED]   = 1'b0;

  // Status outputs used only by the bound checkers and the tests
  wire unused_status = ^{ingest_running, lta_idle, slot_state, slot_ready_valid, slot_ready_head,
                         slot_ready_pair, slot_ready_head2, slot_access_error, commit_tc,
                         slot_owed};

endmodule
