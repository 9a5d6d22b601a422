// ============================================================================
// hx_csr.v : AXI4-Lite registers, run control, counters and interrupt
// ============================================================================
`include "hx_defs.vh"
`include "hx_regs.vh"

module hx_csr #(
    parameter NUM_ANT = `HX_BUILD_NUM_ANT,
    parameter NUM_ENG = `HX_BUILD_NUM_ENG
) (
    input  wire                                 clk,
    input  wire                                 rst,
    // AXI4-Lite slave
    input  wire [          `HX_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                          2:0] s_axil_awprot,
    input  wire                                 s_axil_awvalid,
    output wire                                 s_axil_awready,
    input  wire [          `HX_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [        `HX_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  wire                                 s_axil_wvalid,
    output wire                                 s_axil_wready,
    output wire [                          1:0] s_axil_bresp,
    output wire                                 s_axil_bvalid,
    input  wire                                 s_axil_bready,
    input  wire [          `HX_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                          2:0] s_axil_arprot,
    input  wire                                 s_axil_arvalid,
    output wire                                 s_axil_arready,
    output wire [          `HX_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                          1:0] s_axil_rresp,
    output wire                                 s_axil_rvalid,
    input  wire                                 s_axil_rready,
    output wire                                 irq,
    // run control and commit
    output wire                                 run_start,
    output wire                                 run_stop,
    output wire                                 running,
    output wire                                 commit,
    output wire [                `HX_CFG_W-1:0] cfg_shadow,
    output wire [                  NUM_ANT-1:0] ant_enable_shadow,
    input  wire                                 commit_pending,
    input  wire                                 commit_done,
    input  wire [                `HX_CFG_W-1:0] cfg_active,
    input  wire [                  NUM_ANT-1:0] ant_enable_active,
    output wire [          `HX_SUB_MASKS_W-1:0] sub_blocks_shadow,
    output wire [      `HX_SUB_INTERVALS_W-1:0] sub_intervals_shadow,
    output wire [              `HX_NUM_SUB-1:0] commit_subs,
    input  wire [          `HX_SUB_MASKS_W-1:0] sub_blocks_active,
    input  wire [      `HX_SUB_INTERVALS_W-1:0] sub_intervals_active,
    output wire [              `HX_NUM_SUB-1:0] sk_enable_shadow,
    output wire [         `HX_SK_WINDOWS_W-1:0] sk_windows_shadow,
    input  wire [              `HX_NUM_SUB-1:0] sk_enable_active,
    input  wire [         `HX_SK_WINDOWS_W-1:0] sk_windows_active,
    // Walsh demodulation
    output wire [              `HX_WALSH_W-1:0] walsh_shadow,
    output wire [`HX_WALSH_INDEX_W*NUM_ANT-1:0] walsh_index_shadow,
    input  wire [              `HX_WALSH_W-1:0] walsh_active,
    input  wire [`HX_WALSH_INDEX_W*NUM_ANT-1:0] walsh_index_active,
    // timed commits
    output wire                                 commit_timed,
    output wire [                  `HX_T_W-1:0] commit_time,
    input  wire                                 commit_ack,
    input  wire                                 commit_late,
    input  wire [                  `HX_T_W-1:0] commit_tc,
    // tied-array beams
    output wire [               `HX_BEAM_W-1:0] beam_shadow,
    input  wire [               `HX_BEAM_W-1:0] beam_active,
    input  wire [           `HX_BEAM_BANKS-1:0] bank_frames,
    input  wire [     `HX_BEAM_SAT_COUNT_W-1:0] beam_sat_count,
    // weight window
    output wire                                 win_valid,
    output wire                                 win_write,
    output wire                                 win_bank,
    output wire [           `HX_BEAM_IDX_W-1:0] win_beam,
    output wire [                `HX_ANT_W-1:0] win_ant,
    output wire                                 win_word,
    output wire [          `HX_AXIL_DATA_W-1:0] win_wdata,
    input  wire                                 win_done,
    input  wire [          `HX_AXIL_DATA_W-1:0] win_rdata,
    // spectral-kurtosis flags
    input  wire                                 sk_flag,
    input  wire [                `HX_ANT_W-1:0] sk_flag_ant,
    // static configuration
    output wire [           `HX_AXI_ADDR_W-1:0] region0_base,
    output wire [           `HX_AXI_ADDR_W-1:0] region1_base,
    output wire [                         31:0] close_timeout,
    output wire [ `HX_WINDOW_AHEAD_LIMIT_W-1:0] ahead_limit,
    output wire [      `HX_WINDOW_QUORUM_W-1:0] quorum,
    // test pattern source
    output wire                                 tpg_enable,
    output wire                                 tpg_pattern,
    output wire                                 tpg_width,
    output wire [        `HX_GROUP_COUNT_W-1:0] tpg_groups,
    output wire [                         31:0] tpg_period,
    output wire [                         31:0] tpg_seed,
    output wire [                  `HX_T_W-1:0] tpg_t0,
    output wire [                  NUM_ANT-1:0] tpg_ant,
    // status from the units
    input  wire                                 stop_done,
    input  wire                                 sweep_busy,
    input  wire [        2*`HX_NUM_RECORDS-1:0] record_state,
    input  wire [           `HX_NUM_EVENTS-1:0] events,
    input  wire [                `HX_SUB_W-1:0] integration_sent_sub,
    input  wire [                  NUM_ENG-1:0] engine_busy
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam DATA_W = `HX_AXIL_DATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam WORD_ADDR_W = `HX_AXIL_ADDR_W - 2;
  localparam MAX_ENG = 4;
  localparam NUM_COUNTERS = `HX_NUM_EVENTS;
  localparam COUNT_SEL_W = $clog2(NUM_COUNTERS);
  localparam BUSY_SEL_W = (NUM_ENG > 1) ? $clog2(NUM_ENG) : 1;
  localparam NUM_SUB = `HX_NUM_SUB;
  localparam BLOCKS = `HX_MAX_BLOCKS;
  localparam INTERVAL_W = `HX_INTERVAL_W;
  localparam MASKS_W = `HX_SUB_MASKS_W;
  localparam INTERVALS_W = `HX_SUB_INTERVALS_W;
  localparam UPPER_W = INTERVALS_W - INTERVAL_W;
  localparam SK_WINDOW_W = `HX_SK_WINDOW_W;
  localparam SK_WINDOWS_W = `HX_SK_WINDOWS_W;
  localparam RESP_OKAY = 2'b00;
  localparam RESP_SLVERR = 2'b10;

  localparam [1:0] RUN_STOPPED = 2'd0;
  localparam [1:0] RUN_RUNNING = 2'd1;
  localparam [1:0] RUN_STOPPING = 2'd2;

  localparam [DATA_W-1:0] ID_VALUE = `HX_ID_RESET;
  localparam [DATA_W-1:0] CONFIG_RESET = 32'h0001_0000;
  localparam [DATA_W-1:0] REGION1_RESET = 32'h0800_0000;
  localparam [DATA_W-1:0] TIMEOUT_RESET = 32'd24576;
  localparam [DATA_W-1:0] WINDOW_RESET = 32'h0000_0204;
  localparam [DATA_W-1:0] TPG_CTRL_RESET = 32'h0001_0000;
  localparam [DATA_W-1:0] TPG_PERIOD_RESET = 32'd12288;
  localparam [DATA_W-1:0] TPG_SEED_RESET = 32'h1234_5678;
  localparam ANT_LO_W = (NUM_ANT > 32) ? 32 : NUM_ANT;
  localparam ANT_HI_W = (NUM_ANT > 32) ? NUM_ANT - 32 : 1;
  localparam TILES_FULL = (NUM_ANT == `HX_LARGE_NUM_ANT) ? `HX_LARGE_TILES_FULL : `HX_SMALL_TILES_FULL;
  localparam TILES_PAR = (NUM_ANT == `HX_LARGE_NUM_ANT) ? `HX_LARGE_TILES_PAR : `HX_SMALL_TILES_PAR;
  localparam [DATA_W-1:0] BUILD_VALUE = (TILES_PAR << `HX_BUILD_TILES_PARALLEL_LSB) |
      (TILES_FULL << `HX_BUILD_TILES_FULL_LSB) | (`HX_NUM_SLOTS << `HX_BUILD_SLOTS_LSB) |
      (NUM_ENG << `HX_BUILD_ENGINES_LSB) | (NUM_ANT << `HX_BUILD_ANTENNAS_LSB);

  localparam [`HX_AXIL_ADDR_W-1:0] COUNT_BASE = `HX_REG_COUNT_PKT_ACCEPTED;
  localparam [`HX_AXIL_ADDR_W-1:0] BUSY_BASE = `HX_REG_ENGINE_BUSY0;
  localparam [`HX_AXIL_ADDR_W-1:0] SUB_CONFIG_BASE = `HX_REG_SUB_CONFIG0;
  localparam [`HX_AXIL_ADDR_W-1:0] ACTIVE_SUB_BASE = `HX_REG_ACTIVE_SUB0;
  localparam [`HX_AXIL_ADDR_W-1:0] SUB_SENT_BASE = `HX_REG_SUB_SENT0;
  localparam [`HX_AXIL_ADDR_W-1:0] SK_WINDOW_BASE = `HX_REG_SK_WINDOW0;
  localparam [`HX_AXIL_ADDR_W-1:0] ACTIVE_SK_BASE = `HX_REG_ACTIVE_SK_WINDOW0;
  localparam [`HX_AXIL_ADDR_W-1:0] INDEX_BASE = `HX_REG_WALSH_INDEX0;
  localparam [`HX_AXIL_ADDR_W-1:0] ACTIVE_INDEX_BASE = `HX_REG_ACTIVE_WALSH_INDEX0;

  // Walsh indices, four antennas to a register word
  localparam WALSH_W = `HX_WALSH_W;
  localparam INDEX_W = `HX_WALSH_INDEX_W;
  localparam INDICES_W = INDEX_W * NUM_ANT;
  localparam INDEX_WORDS = 16;
  localparam INDEX_WORDS_BUILT = NUM_ANT / STRB_W;
  localparam INDEX_SEL_W = 4;

  // Weight window word {beam, antenna, word} below BEAM_WINDOW_BASE
  localparam [`HX_AXIL_ADDR_W-1:0] WINDOW_BASE = `HX_BEAM_WINDOW_BASE;
  localparam BEAM_CTRL_W = `HX_BEAM_BANK_LSB;
  localparam WIN_SEL_W = `HX_BEAM_IDX_W + `HX_ANT_W + 1;
  localparam [`HX_ANT_W:0] ANT_LIMIT = NUM_ANT;

  // Subarray 0 holds every block of the build after reset
  localparam NUM_BLOCKS = NUM_ANT / `HX_ANT_PER_BLOCK;
  localparam [BLOCKS-1:0] BUILD_BLOCKS = (1 << NUM_BLOCKS) - 1;
  localparam [MASKS_W-1:0] SUB_BLOCKS_RESET = {{(MASKS_W - BLOCKS) {1'b0}}, BUILD_BLOCKS};

  // --------------------------------------------------------------------------
  // Write channel
  // --------------------------------------------------------------------------
  reg                    aw_held_reg;
  reg  [WORD_ADDR_W-1:0] aw_addr_reg;
  reg                    w_held_reg;
  reg  [     DATA_W-1:0] w_data_reg;
  reg  [     STRB_W-1:0] w_strb_reg;
  reg                    bvalid_reg;
  reg  [            1:0] bresp_reg;
  reg                    wwin_wait_reg;
  wire                   wwin_done;

  wire                   aw_take = s_axil_awvalid && s_axil_awready;
  wire                   w_take = s_axil_wvalid && s_axil_wready;
  wire                   write_fire = aw_held_reg && w_held_reg;
  wire [     DATA_W-1:0] byte_mask;

  genvar b;
  generate
    for (b = 0; b < STRB_W; b = b + 1) begin : g_mask
      assign byte_mask[8*b+:8] = {8{w_strb_reg[b]}};
    end
  endgenerate

  assign s_axil_awready = !rst && !aw_held_reg && !bvalid_reg && !wwin_wait_reg;
  assign s_axil_wready  = !rst && !w_held_reg && !bvalid_reg && !wwin_wait_reg;
  assign s_axil_bvalid  = bvalid_reg;
  assign s_axil_bresp   = bresp_reg;

  // --------------------------------------------------------------------------
  // Write decode
  // --------------------------------------------------------------------------
  wire [`HX_AXIL_ADDR_W-1:0] wr_addr = {aw_addr_reg, 2'b00};
  wire wr_ctrl = write_fire && (wr_addr == `HX_REG_CTRL);
  wire wr_config = write_fire && (wr_addr == `HX_REG_CONFIG);
  wire wr_ant_lo = write_fire && (wr_addr == `HX_REG_ANT_ENABLE_LO);
  wire wr_ant_hi = write_fire && (wr_addr == `HX_REG_ANT_ENABLE_HI);
  wire wr_irq_status = write_fire && (wr_addr == `HX_REG_IRQ_STATUS);
  wire wr_irq_enable = write_fire && (wr_addr == `HX_REG_IRQ_ENABLE);
  wire [`HX_AXIL_ADDR_W-1:0] wr_sub_offset = wr_addr - SUB_CONFIG_BASE;
  wire wr_sub_addr = (wr_addr >= SUB_CONFIG_BASE) && (wr_addr < SUB_CONFIG_BASE + 4 * NUM_SUB);
  wire wr_sub_config = write_fire && wr_sub_addr;
  wire [`HX_SUB_W-1:0] wr_sub = wr_sub_offset[2+:`HX_SUB_W];
  wire wr_sk_enable = write_fire && (wr_addr == `HX_REG_SK_ENABLE);
  wire [`HX_AXIL_ADDR_W-1:0] wr_sk_offset = wr_addr - SK_WINDOW_BASE;
  wire wr_sk_window_addr = (wr_addr >= SK_WINDOW_BASE) && (wr_addr < SK_WINDOW_BASE + 4 * NUM_SUB);
  wire wr_sk_window = write_fire && wr_sk_window_addr;
  wire [`HX_SUB_W-1:0] wr_sk_sub = wr_sk_offset[2+:`HX_SUB_W];
  wire wr_sk_status_lo = write_fire && (wr_addr == `HX_REG_SK_STATUS_LO);
  wire wr_sk_status_hi = write_fire && (wr_addr == `HX_REG_SK_STATUS_HI);
  wire wr_walsh_ctrl = write_fire && (wr_addr == `HX_REG_WALSH_CTRL);
  wire wr_walsh_offset = write_fire && (wr_addr == `HX_REG_WALSH_OFFSET);
  wire wr_commit_time = write_fire && (wr_addr == `HX_REG_COMMIT_TIME);
  wire wr_beam_ctrl = write_fire && (wr_addr == `HX_REG_BEAM_CTRL);
  wire wr_window_addr = (wr_addr >= WINDOW_BASE);
  wire [WIN_SEL_W-1:0] wr_window_sel = wr_addr[2+:WIN_SEL_W];
  wire wr_window_built = ({1'b0, wr_window_sel[1+:`HX_ANT_W]} < ANT_LIMIT);
  wire [`HX_AXIL_ADDR_W-1:0] wr_index_offset = wr_addr - INDEX_BASE;
  wire wr_index_addr = (wr_addr >= INDEX_BASE) && (wr_addr < INDEX_BASE + 4 * INDEX_WORDS);
  wire wr_index = write_fire && wr_index_addr;
  wire [INDEX_SEL_W-1:0] wr_index_word = wr_index_offset[2+:INDEX_SEL_W];
  wire wr_static_addr = (wr_addr == `HX_REG_REGION0_BASE) || (wr_addr == `HX_REG_REGION1_BASE) ||
      (wr_addr == `HX_REG_CLOSE_TIMEOUT) || (wr_addr == `HX_REG_WINDOW) ||
      (wr_addr == `HX_REG_TPG_CTRL) || (wr_addr == `HX_REG_TPG_PERIOD) ||
      (wr_addr == `HX_REG_TPG_SEED) || (wr_addr == `HX_REG_TPG_T0) ||
      (wr_addr == `HX_REG_TPG_ANT_LO) || (wr_addr == `HX_REG_TPG_ANT_HI);
  wire wr_ro_addr = (wr_addr == `HX_REG_ID) || (wr_addr == `HX_REG_BUILD) ||
      (wr_addr == `HX_REG_STATUS) || (wr_addr == `HX_REG_ACTIVE_CONFIG) ||
      (wr_addr == `HX_REG_ACTIVE_ANT_LO) || (wr_addr == `HX_REG_ACTIVE_ANT_HI) ||
      (wr_addr == `HX_REG_CYCLES) || (wr_addr == `HX_REG_RECORD_STATE) ||
      (wr_addr == `HX_REG_ACTIVE_SK_ENABLE) ||
      ((wr_addr >= ACTIVE_SK_BASE) && (wr_addr < ACTIVE_SK_BASE + 4 * NUM_SUB)) ||
      (wr_addr == `HX_REG_ACTIVE_WALSH_CTRL) || (wr_addr == `HX_REG_ACTIVE_WALSH_OFFSET) ||
      (wr_addr == `HX_REG_COMMIT_TC) || (wr_addr == `HX_REG_BEAM_STATUS) ||
      (wr_addr == `HX_REG_ACTIVE_BEAM_CTRL) ||
      ((wr_addr >= ACTIVE_INDEX_BASE) && (wr_addr < ACTIVE_INDEX_BASE + 4 * INDEX_WORDS)) ||
      ((wr_addr >= ACTIVE_SUB_BASE) && (wr_addr < ACTIVE_SUB_BASE + 4 * NUM_SUB)) ||
      ((wr_addr >= SUB_SENT_BASE) && (wr_addr < SUB_SENT_BASE + 4 * NUM_SUB)) ||
      ((wr_addr >= COUNT_BASE) && (wr_addr < COUNT_BASE + 4 * NUM_COUNTERS)) ||
      ((wr_addr >= BUSY_BASE) && (wr_addr < BUSY_BASE + 4 * MAX_ENG));
  wire wr_rw_addr = (wr_addr == `HX_REG_CTRL) || (wr_addr == `HX_REG_CONFIG) ||
      (wr_addr == `HX_REG_ANT_ENABLE_LO) || (wr_addr == `HX_REG_ANT_ENABLE_HI) ||
      (wr_addr == `HX_REG_IRQ_STATUS) || (wr_addr == `HX_REG_IRQ_ENABLE) || wr_sub_addr ||
      (wr_addr == `HX_REG_SK_ENABLE) || wr_sk_window_addr ||
      (wr_addr == `HX_REG_SK_STATUS_LO) || (wr_addr == `HX_REG_SK_STATUS_HI) ||
      (wr_addr == `HX_REG_WALSH_CTRL) || (wr_addr == `HX_REG_WALSH_OFFSET) ||
      (wr_addr == `HX_REG_COMMIT_TIME) || wr_index_addr || (wr_addr == `HX_REG_BEAM_CTRL) ||
      wr_window_addr;

  reg [1:0] run_state_reg;
  wire stopped = (run_state_reg == RUN_STOPPED);
  wire wr_static = write_fire && wr_static_addr && stopped;
  wire shadow_busy;
  wire window_refusal = write_fire && wr_window_addr && wr_window_built && shadow_busy;
  wire window_forward = write_fire && wr_window_addr && wr_window_built && !shadow_busy;
  wire [1:0] write_resp = ((wr_rw_addr || wr_ro_addr || (wr_static_addr && stopped)) &&
                           !window_refusal) ? RESP_OKAY : RESP_SLVERR;

  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg <= 1'b0;
      aw_addr_reg <= {WORD_ADDR_W{1'b0}};
      w_held_reg  <= 1'b0;
      w_data_reg  <= {DATA_W{1'b0}};
      w_strb_reg  <= {STRB_W{1'b0}};
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_held_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr[`HX_AXIL_ADDR_W-1:2];
      end
      if (w_take) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end
      if (write_fire) begin
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
        bvalid_reg  <= !window_forward;
        bresp_reg   <= write_resp;
      end else if (wwin_done) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= RESP_OKAY;
      end else if (bvalid_reg && s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control pulses
  // --------------------------------------------------------------------------
  wire ctrl_start = wr_ctrl && w_strb_reg[0] && w_data_reg[`HX_CTRL_START_LSB];
  wire ctrl_stop = wr_ctrl && w_strb_reg[0] && w_data_reg[`HX_CTRL_STOP_LSB];
  wire ctrl_commit = wr_ctrl && w_strb_reg[0] && w_data_reg[`HX_CTRL_COMMIT_LSB];
  wire ctrl_clear = wr_ctrl && w_strb_reg[0] && w_data_reg[`HX_CTRL_CLEAR_COUNTERS_LSB];
  wire ctrl_timed = wr_ctrl && w_strb_reg[1] && w_data_reg[`HX_CTRL_TIMED_LSB];
  wire ctrl_swap = wr_ctrl && w_strb_reg[1] && w_data_reg[`HX_CTRL_SWAP_LSB];

  // --------------------------------------------------------------------------
  // Shadow and static registers
  // --------------------------------------------------------------------------
  reg [DATA_W-1:0] config_reg;
  reg [DATA_W-1:0] ant_lo_reg;
  reg [DATA_W-1:0] ant_hi_reg;
  reg [DATA_W-1:0] region0_reg;
  reg [DATA_W-1:0] region1_reg;
  reg [DATA_W-1:0] timeout_reg;
  reg [DATA_W-1:0] window_reg;
  reg [DATA_W-1:0] tpg_ctrl_reg;
  reg [DATA_W-1:0] tpg_period_reg;
  reg [DATA_W-1:0] tpg_seed_reg;
  reg [DATA_W-1:0] tpg_t0_reg;
  reg [DATA_W-1:0] tpg_ant_lo_reg;
  reg [DATA_W-1:0] tpg_ant_hi_reg;

  localparam [DATA_W-1:0] CONFIG_MASK = (((1 << `HX_CONFIG_GROUPS_W) - 1) << `HX_CONFIG_GROUPS_LSB) |
      (((1 << `HX_CONFIG_INTERVAL_W) - 1) << `HX_CONFIG_INTERVAL_LSB) |
      (1 << `HX_CONFIG_WIDTH_LSB) | (1 << `HX_CONFIG_MODE_LSB);
  localparam [2*DATA_W-1:0] ANT_MASK = (NUM_ANT >= 2 * DATA_W) ? {(2 * DATA_W) {1'b1}} :
      ((({{(2 * DATA_W - 1) {1'b0}}, 1'b1}) << NUM_ANT) - 1'b1);
  localparam [DATA_W-1:0] ANT_LO_MASK = ANT_MASK[DATA_W-1:0];
  localparam [DATA_W-1:0] ANT_HI_MASK = ANT_MASK[2*DATA_W-1:DATA_W];
  localparam [DATA_W-1:0] BASE_MASK = {
    {(DATA_W - `HX_REGION_ALIGN_W) {1'b1}}, {`HX_REGION_ALIGN_W{1'b0}}
  };
  localparam [DATA_W-1:0] WINDOW_MASK =
      (((1 << `HX_WINDOW_QUORUM_W) - 1) << `HX_WINDOW_QUORUM_LSB) |
      (((1 << `HX_WINDOW_AHEAD_LIMIT_W) - 1) << `HX_WINDOW_AHEAD_LIMIT_LSB);
  localparam [`HX_CFG_W-1:0] CFG_RESET = {
    CONFIG_RESET[`HX_CONFIG_GROUPS_LSB+:`HX_GROUP_COUNT_W],
    CONFIG_RESET[`HX_CONFIG_INTERVAL_LSB+:`HX_INTERVAL_W],
    CONFIG_RESET[`HX_CONFIG_WIDTH_LSB],
    CONFIG_RESET[`HX_CONFIG_MODE_LSB]
  };
  localparam [DATA_W-1:0] TPG_CTRL_MASK =
      (((1 << `HX_TPG_CTRL_GROUPS_W) - 1) << `HX_TPG_CTRL_GROUPS_LSB) |
      (1 << `HX_TPG_CTRL_WIDTH_LSB) | (1 << `HX_TPG_CTRL_PATTERN_LSB) |
      (1 << `HX_TPG_CTRL_ENABLE_LSB);

  localparam [DATA_W-1:0] SUB_CONFIG_MASK =
      (((1 << `HX_SUB_CONFIG0_INTERVAL_W) - 1) << `HX_SUB_CONFIG0_INTERVAL_LSB) |
      (((1 << `HX_SUB_CONFIG0_BLOCKS_W) - 1) << `HX_SUB_CONFIG0_BLOCKS_LSB);

  wire [DATA_W-1:0] write_value = w_data_reg & byte_mask;
  wire [DATA_W-1:0] sub_config_next;

  function [DATA_W-1:0] merge;
    input [DATA_W-1:0] old_value;
    input [DATA_W-1:0] field_mask;
    begin
      merge = ((old_value & ~byte_mask) | write_value) & field_mask;
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      config_reg <= CONFIG_RESET;
      ant_lo_reg <= ANT_LO_MASK;
      ant_hi_reg <= ANT_HI_MASK;
      region0_reg <= {DATA_W{1'b0}};
      region1_reg <= REGION1_RESET;
      timeout_reg <= TIMEOUT_RESET;
      window_reg <= WINDOW_RESET;
      tpg_ctrl_reg <= TPG_CTRL_RESET;
      tpg_period_reg <= TPG_PERIOD_RESET;
      tpg_seed_reg <= TPG_SEED_RESET;
      tpg_t0_reg <= {DATA_W{1'b0}};
      tpg_ant_lo_reg <= ANT_LO_MASK;
      tpg_ant_hi_reg <= ANT_HI_MASK;
    end else begin
      if (wr_config) config_reg <= merge(config_reg, CONFIG_MASK);
      if (wr_sub_config && (wr_sub == 0))
        config_reg[`HX_CONFIG_INTERVAL_LSB+:INTERVAL_W] <=
            sub_config_next[`HX_SUB_CONFIG0_INTERVAL_LSB+:INTERVAL_W];
      if (wr_ant_lo) ant_lo_reg <= merge(ant_lo_reg, ANT_LO_MASK);
      if (wr_ant_hi) ant_hi_reg <= merge(ant_hi_reg, ANT_HI_MASK);
      if (wr_static && (wr_addr == `HX_REG_REGION0_BASE))
        region0_reg <= merge(region0_reg, BASE_MASK);
      if (wr_static && (wr_addr == `HX_REG_REGION1_BASE))
        region1_reg <= merge(region1_reg, BASE_MASK);
      if (wr_static && (wr_addr == `HX_REG_CLOSE_TIMEOUT))
        timeout_reg <= merge(timeout_reg, {DATA_W{1'b1}});
      if (wr_static && (wr_addr == `HX_REG_WINDOW)) window_reg <= merge(window_reg, WINDOW_MASK);
      if (wr_static && (wr_addr == `HX_REG_TPG_CTRL))
        tpg_ctrl_reg <= merge(tpg_ctrl_reg, TPG_CTRL_MASK);
      if (wr_static && (wr_addr == `HX_REG_TPG_PERIOD))
        tpg_period_reg <= merge(tpg_period_reg, {DATA_W{1'b1}});
      if (wr_static && (wr_addr == `HX_REG_TPG_SEED))
        tpg_seed_reg <= merge(tpg_seed_reg, {DATA_W{1'b1}});
      if (wr_static && (wr_addr == `HX_REG_TPG_T0)) tpg_t0_reg <= merge(tpg_t0_reg, {DATA_W{1'b1}});
      if (wr_static && (wr_addr == `HX_REG_TPG_ANT_LO))
        tpg_ant_lo_reg <= merge(tpg_ant_lo_reg, ANT_LO_MASK);
      if (wr_static && (wr_addr == `HX_REG_TPG_ANT_HI))
        tpg_ant_hi_reg <= merge(tpg_ant_hi_reg, ANT_HI_MASK);
    end
  end

  // --------------------------------------------------------------------------
  // Subarray shadow registers
  // --------------------------------------------------------------------------
  // The INTERVAL of subarray 0 is the INTERVAL field of CONFIG, so only
  // subarrays 1 to 3 keep an interval here.
  reg  [    MASKS_W-1:0] sub_blocks_reg;
  reg  [    UPPER_W-1:0] sub_upper_reg;
  wire [INTERVALS_W-1:0] sub_intervals;
  wire [     DATA_W-1:0] sub_config_value[0:NUM_SUB-1];

  assign sub_intervals = {sub_upper_reg, config_reg[`HX_CONFIG_INTERVAL_LSB+:INTERVAL_W]};

  genvar s;
  generate
    for (s = 0; s < NUM_SUB; s = s + 1) begin : g_sub_config
      assign sub_config_value[s] =
          ({{(DATA_W - INTERVAL_W) {1'b0}}, sub_intervals[INTERVAL_W*s+:INTERVAL_W]}
           << `HX_SUB_CONFIG0_INTERVAL_LSB) |
          ({{(DATA_W - BLOCKS) {1'b0}}, sub_blocks_reg[BLOCKS*s+:BLOCKS]}
           << `HX_SUB_CONFIG0_BLOCKS_LSB);
    end
  endgenerate

  assign sub_config_next = merge(sub_config_value[wr_sub], SUB_CONFIG_MASK);

  always @(posedge clk) begin
    if (rst) begin
      sub_blocks_reg <= SUB_BLOCKS_RESET;
      sub_upper_reg  <= {UPPER_W{1'b0}};
    end else if (wr_sub_config) begin
      sub_blocks_reg[BLOCKS*wr_sub+:BLOCKS] <= sub_config_next[`HX_SUB_CONFIG0_BLOCKS_LSB+:BLOCKS];
      if (wr_sub != 0)
        sub_upper_reg[INTERVAL_W*(wr_sub-1'b1)+:INTERVAL_W] <=
            sub_config_next[`HX_SUB_CONFIG0_INTERVAL_LSB+:INTERVAL_W];
    end
  end

  // --------------------------------------------------------------------------
  // Spectral-kurtosis shadow registers
  // --------------------------------------------------------------------------
  localparam [DATA_W-1:0] SK_ENABLE_MASK =
      ((1 << `HX_SK_ENABLE_ENABLE_W) - 1) << `HX_SK_ENABLE_ENABLE_LSB;
  localparam [SK_WINDOW_W-1:0] SK_WINDOW_RESET = `HX_SK_WINDOW0_RESET;
  localparam [SK_WINDOWS_W-1:0] SK_WINDOWS_RESET = {NUM_SUB{SK_WINDOW_RESET}};

  reg  [     NUM_SUB-1:0] sk_enable_reg;
  reg  [SK_WINDOWS_W-1:0] sk_windows_reg;
  wire [ SK_WINDOW_W-1:0] sk_window_old = sk_windows_reg[SK_WINDOW_W*wr_sk_sub+:SK_WINDOW_W];
  wire [      DATA_W-1:0] sk_enable_next;
  wire [      DATA_W-1:0] sk_window_next;

  assign sk_enable_next = merge({{(DATA_W - NUM_SUB) {1'b0}}, sk_enable_reg}, SK_ENABLE_MASK);
  assign sk_window_next = merge(sk_window_old, {DATA_W{1'b1}});

  always @(posedge clk) begin
    if (rst) begin
      sk_enable_reg  <= {NUM_SUB{1'b0}};
      sk_windows_reg <= SK_WINDOWS_RESET;
    end else begin
      if (wr_sk_enable) sk_enable_reg <= sk_enable_next[`HX_SK_ENABLE_ENABLE_LSB+:NUM_SUB];
      if (wr_sk_window) sk_windows_reg[SK_WINDOW_W*wr_sk_sub+:SK_WINDOW_W] <= sk_window_next;
    end
  end

  // --------------------------------------------------------------------------
  // Walsh shadow registers and the commit time
  // --------------------------------------------------------------------------
  localparam [DATA_W-1:0] WALSH_CTRL_MASK =
      (((1 << `HX_WALSH_CTRL_BLANK_W) - 1) << `HX_WALSH_CTRL_BLANK_LSB) |
      (((1 << `HX_WALSH_CTRL_STEP_W) - 1) << `HX_WALSH_CTRL_STEP_LSB) |
      (1 << `HX_WALSH_CTRL_ENABLE_LSB);
  localparam [DATA_W-1:0] WALSH_OFFSET_MASK =
      ((1 << `HX_WALSH_OFFSET_OFFSET_W) - 1) << `HX_WALSH_OFFSET_OFFSET_LSB;
  localparam [DATA_W-1:0] INDEX_MASK = {STRB_W{{(8 - INDEX_W) {1'b0}}, {INDEX_W{1'b1}}}};

  reg [DATA_W-1:0] walsh_ctrl_reg;
  reg [DATA_W-1:0] walsh_offset_reg;
  reg [DATA_W-1:0] commit_time_reg;
  reg [INDICES_W-1:0] walsh_index_reg;
  wire [DATA_W-1:0] index_word_value[0:INDEX_WORDS-1];
  wire [DATA_W-1:0] active_index_value[0:INDEX_WORDS-1];

  wire [WALSH_W-1:0] walsh_value = {
    walsh_offset_reg[`HX_WALSH_OFFSET_OFFSET_LSB+:`HX_WALSH_OFFSET_W],
    walsh_ctrl_reg[`HX_WALSH_CTRL_BLANK_LSB+:`HX_WALSH_BLANK_W],
    walsh_ctrl_reg[`HX_WALSH_CTRL_STEP_LSB+:`HX_WALSH_STEP_W],
    walsh_ctrl_reg[`HX_WALSH_CTRL_ENABLE_LSB]
  };

  // merge is called outside the static register block only in continuous
  // assignments, because Yosys gives its locals one driver per clocked block.
  wire [DATA_W-1:0] walsh_ctrl_next = merge(walsh_ctrl_reg, WALSH_CTRL_MASK);
  wire [DATA_W-1:0] walsh_offset_next = merge(walsh_offset_reg, WALSH_OFFSET_MASK);
  wire [DATA_W-1:0] commit_time_next = merge(commit_time_reg, {DATA_W{1'b1}});

  always @(posedge clk) begin
    if (rst) begin
      walsh_ctrl_reg   <= {DATA_W{1'b0}};
      walsh_offset_reg <= {DATA_W{1'b0}};
      commit_time_reg  <= {DATA_W{1'b0}};
    end else begin
      if (wr_walsh_ctrl) walsh_ctrl_reg <= walsh_ctrl_next;
      if (wr_walsh_offset) walsh_offset_reg <= walsh_offset_next;
      if (wr_commit_time) commit_time_reg <= commit_time_next;
    end
  end

  // Words past the antennas of the build read zero and ignore writes
  genvar i;
  genvar j;
  generate
    for (i = 0; i < INDEX_WORDS; i = i + 1) begin : g_index_word
      if (i < INDEX_WORDS_BUILT) begin : g_built
        wire [DATA_W-1:0] next_value = merge(index_word_value[i], INDEX_MASK);

        for (j = 0; j < STRB_W; j = j + 1) begin : g_antenna
          localparam A = STRB_W * i + j;
          assign index_word_value[i][8*j+:8]   = {1'b0, walsh_index_reg[INDEX_W*A+:INDEX_W]};
          assign active_index_value[i][8*j+:8] = {1'b0, walsh_index_active[INDEX_W*A+:INDEX_W]};

          always @(posedge clk) begin
            if (rst) begin
              walsh_index_reg[INDEX_W*A+:INDEX_W] <= {INDEX_W{1'b0}};
            end else if (wr_index && (wr_index_word == i)) begin
              walsh_index_reg[INDEX_W*A+:INDEX_W] <= next_value[8*j+:INDEX_W];
            end
          end
        end

        wire unused_next = ^next_value;
      end else begin : g_absent
        assign index_word_value[i]   = {DATA_W{1'b0}};
        assign active_index_value[i] = {DATA_W{1'b0}};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Beam shadow register
  // --------------------------------------------------------------------------
  localparam [DATA_W-1:0] BEAM_CTRL_MASK = (1 << BEAM_CTRL_W) - 1;

  reg  [DATA_W-1:0] beam_ctrl_reg;
  wire [DATA_W-1:0] beam_ctrl_next = merge(beam_ctrl_reg, BEAM_CTRL_MASK);

  always @(posedge clk) begin
    if (rst) begin
      beam_ctrl_reg <= {DATA_W{1'b0}};
    end else if (wr_beam_ctrl) begin
      beam_ctrl_reg <= beam_ctrl_next;
    end
  end

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  wire [`HX_CONFIG_GROUPS_W-1:0] shadow_groups =
      config_reg[`HX_CONFIG_GROUPS_LSB+:`HX_CONFIG_GROUPS_W];
  wire [`HX_CONFIG_INTERVAL_W-1:0] shadow_interval =
      config_reg[`HX_CONFIG_INTERVAL_LSB+:`HX_CONFIG_INTERVAL_W];
  wire [NUM_SUB-1:0] interval_legal;

  generate
    for (s = 0; s < NUM_SUB; s = s + 1) begin : g_interval_legal
      assign interval_legal[s] = (sub_intervals[INTERVAL_W*s+:INTERVAL_W] <= `HX_MAX_INTERVAL);
    end
  endgenerate

  wire shadow_legal = (shadow_groups != 0) && (shadow_groups <= `HX_MAX_GROUPS) &&
      (&interval_legal);
  wire is_running = (run_state_reg == RUN_RUNNING);

  // Subarrays named by the write, all four for a START or SUBARRAYS of 0
  wire [NUM_SUB-1:0] ctrl_subs = w_data_reg[`HX_CTRL_SUBARRAYS_LSB+:`HX_CTRL_SUBARRAYS_W];
  wire [NUM_SUB-1:0] named = (ctrl_start || (ctrl_subs == 0)) ? {NUM_SUB{1'b1}} : ctrl_subs;
  wire [10:0] rule_broken;

  // A START is held to the mask rules 1 to 4 and to rule 7 only. Rules 5, 6,
  // 8, 9 and 12 cannot break with all four named, but rule 10 can.
  wire start_broken = (|rule_broken[3:0]) || rule_broken[6];
  wire commit_broken = |rule_broken;

  // The rules are checked in the write cycle. The deepest, rule 9, is an
  // XOR and a 7-bit OR per antenna, then an OR tree over the antennas, two
  // gate levels more than rule 6, and the 477-bit compare of rule 10 is a
  // tree of about the same depth.
  wire start_try = stopped && ctrl_start && !ctrl_stop && !sweep_busy;
  wire start_accept = start_try && shadow_legal && !start_broken;
  wire start_illegal = start_try && !shadow_legal;
  wire start_refuse = start_try && start_broken;
  wire stop_accept = is_running && ctrl_stop;
  wire stop_finish = (run_state_reg == RUN_STOPPING) && stop_done;

  // Commit requests
  reg ack_wait_reg;
  wire commit_busy = commit_pending || ack_wait_reg;
  wire commit_try = is_running && ctrl_commit && !ctrl_start && !ctrl_stop;
  wire commit_accept = commit_try && !commit_busy && shadow_legal && !commit_broken;
  wire commit_refuse = commit_try && (commit_busy || commit_broken);
  wire commit_illegal = commit_try && !shadow_legal;
  wire write_refusal = commit_refuse || start_refuse;

  // Decision of hx_ingest, ignored once a STOP has cancelled the commit
  wire ingest_ack = ack_wait_reg && commit_ack;
  wire ingest_accept = ingest_ack && !commit_late;
  wire ingest_refuse = ingest_ack && commit_late;

  reg run_start_reg;
  reg run_stop_reg;
  reg commit_reg;
  reg config_error_reg;
  reg commit_refused_reg;
  reg [`HX_CFG_W-1:0] cfg_shadow_reg;
  reg [NUM_ANT-1:0] ant_shadow_reg;
  reg [MASKS_W-1:0] sub_blocks_shadow_reg;
  reg [INTERVALS_W-1:0] sub_intervals_shadow_reg;
  reg [NUM_SUB-1:0] commit_subs_reg;
  reg [NUM_SUB-1:0] sk_enable_shadow_reg;
  reg [SK_WINDOWS_W-1:0] sk_windows_shadow_reg;
  reg [WALSH_W-1:0] walsh_shadow_reg;
  reg [INDICES_W-1:0] index_shadow_reg;
  reg commit_timed_reg;
  reg [`HX_T_W-1:0] commit_time_held_reg;
  reg [`HX_BEAM_W-1:0] beam_shadow_reg;
  reg swap_commit_reg;
  wire applied_bank;
  wire [NUM_ANT-1:0] ant_enable_value;

  wire [`HX_CFG_W-1:0] config_as_cfg;
  assign config_as_cfg[`HX_CFG_MODE_LSB] = config_reg[`HX_CONFIG_MODE_LSB];
  assign config_as_cfg[`HX_CFG_WIDTH_LSB] = config_reg[`HX_CONFIG_WIDTH_LSB];
  assign config_as_cfg[`HX_CFG_INTERVAL_LSB+:`HX_INTERVAL_W] = shadow_interval;
  assign config_as_cfg[`HX_CFG_GROUPS_LSB+:`HX_GROUP_COUNT_W] = shadow_groups;

  always @(posedge clk) begin
    if (rst) begin
      run_state_reg            <= RUN_STOPPED;
      run_start_reg            <= 1'b0;
      run_stop_reg             <= 1'b0;
      commit_reg               <= 1'b0;
      ack_wait_reg             <= 1'b0;
      config_error_reg         <= 1'b0;
      commit_refused_reg       <= 1'b0;
      cfg_shadow_reg           <= CFG_RESET;
      ant_shadow_reg           <= {NUM_ANT{1'b1}};
      sub_blocks_shadow_reg    <= SUB_BLOCKS_RESET;
      sub_intervals_shadow_reg <= {INTERVALS_W{1'b0}};
      commit_subs_reg          <= {NUM_SUB{1'b0}};
      sk_enable_shadow_reg     <= {NUM_SUB{1'b0}};
      sk_windows_shadow_reg    <= SK_WINDOWS_RESET;
      walsh_shadow_reg         <= {WALSH_W{1'b0}};
      index_shadow_reg         <= {INDICES_W{1'b0}};
      commit_timed_reg         <= 1'b0;
      commit_time_held_reg     <= {`HX_T_W{1'b0}};
      beam_shadow_reg          <= {`HX_BEAM_W{1'b0}};
      swap_commit_reg          <= 1'b0;
    end else begin
      run_start_reg <= start_accept;
      run_stop_reg  <= stop_accept;
      commit_reg    <= commit_accept;

      // Waiting for hx_ingest to take or refuse the commit
      if (commit_accept) begin
        ack_wait_reg <= 1'b1;
      end else if (ingest_ack || stop_accept || start_accept) begin
        ack_wait_reg <= 1'b0;
      end

      // The copy is what a start or commit applies, so later shadow writes
      // cannot reach a pending commit.
      if (start_accept || commit_accept) begin
        cfg_shadow_reg           <= config_as_cfg;
        ant_shadow_reg           <= ant_enable_value;
        sub_blocks_shadow_reg    <= sub_blocks_reg;
        sub_intervals_shadow_reg <= sub_intervals;
        commit_subs_reg          <= named;
        sk_enable_shadow_reg     <= sk_enable_reg;
        sk_windows_shadow_reg    <= sk_windows_reg;
        walsh_shadow_reg         <= walsh_value;
        index_shadow_reg         <= walsh_index_reg;
        commit_timed_reg         <= commit_accept && ctrl_timed;
        commit_time_held_reg     <= commit_time_reg;
        beam_shadow_reg          <= {applied_bank ^ ctrl_swap, beam_ctrl_reg[BEAM_CTRL_W-1:0]};
      end

      // A swap COMMIT keeps the older bank in use until it is no longer pending
      if (commit_accept) begin
        swap_commit_reg <= ctrl_swap;
      end else if (start_accept || stop_accept || ingest_refuse) begin
        swap_commit_reg <= 1'b0;
      end

      // A refusal in the cycle of the ingest decision stays flagged
      if (start_accept) begin
        config_error_reg   <= 1'b0;
        commit_refused_reg <= 1'b0;
      end else begin
        config_error_reg <= (config_error_reg && !ingest_accept) || start_illegal || commit_illegal;
        commit_refused_reg <= (commit_refused_reg && !ingest_accept) || write_refusal ||
            ingest_refuse;
      end

      if (start_accept) run_state_reg <= RUN_RUNNING;
      if (stop_accept) run_state_reg <= RUN_STOPPING;
      if (stop_finish) run_state_reg <= RUN_STOPPED;
    end
  end

  assign run_start = run_start_reg;
  assign run_stop = run_stop_reg;
  assign running = is_running;
  assign commit = commit_reg;
  assign cfg_shadow = cfg_shadow_reg;
  assign ant_enable_shadow = ant_shadow_reg;
  assign sub_blocks_shadow = sub_blocks_shadow_reg;
  assign sub_intervals_shadow = sub_intervals_shadow_reg;
  assign commit_subs = commit_subs_reg;
  assign sk_enable_shadow = sk_enable_shadow_reg;
  assign sk_windows_shadow = sk_windows_shadow_reg;
  assign walsh_shadow = walsh_shadow_reg;
  assign walsh_index_shadow = index_shadow_reg;
  assign commit_timed = commit_timed_reg;
  assign commit_time = commit_time_held_reg;
  assign beam_shadow = beam_shadow_reg;

  // A START takes force from the held copy in the cycle after its write.
  // The next write cannot reach the rules before the cycle after that,
  // because the write channel answers every write before taking another.
  hx_csr_rules #(
      .NUM_ANT(NUM_ANT)
  ) u_rules (
      .clk          (clk),
      .rst          (rst),
      .named        (named),
      .shadow_blocks(sub_blocks_reg),
      .shadow_cfg   (config_as_cfg),
      .shadow_enable(ant_enable_value),
      .shadow_walsh (walsh_value),
      .shadow_index (walsh_index_reg),
      .tpg_enable   (tpg_ctrl_reg[`HX_TPG_CTRL_ENABLE_LSB]),
      .shadow_beam  (beam_ctrl_reg[BEAM_CTRL_W-1:0]),
      .swap         (ctrl_swap),
      .held_named   (commit_subs_reg),
      .held_blocks  (sub_blocks_shadow_reg),
      .held_cfg     (cfg_shadow_reg),
      .held_enable  (ant_shadow_reg),
      .held_walsh   (walsh_shadow_reg),
      .held_index   (index_shadow_reg),
      .held_beam    (beam_shadow_reg),
      .apply        (run_start_reg || ingest_accept),
      .applied_bank (applied_bank),
      .broken       (rule_broken)
  );

  // --------------------------------------------------------------------------
  // Weight window
  // --------------------------------------------------------------------------
  // The shadow bank is in use while a swap COMMIT waits for its ack or is
  // pending, or while a frame of that bank holds a slot.
  wire shadow_bank = !applied_bank;
  wire swap_busy = swap_commit_reg && (ack_wait_reg || commit_pending);

  assign shadow_busy = swap_busy || bank_frames[shadow_bank];

  // Accesses wait in their channel until hx_beam answers, so at most one
  // write and one read are queued. The write goes first.
  reg                  wwin_queued_reg;
  reg                  wwin_bank_reg;
  reg  [WIN_SEL_W-1:0] wwin_sel_reg;
  reg  [   DATA_W-1:0] wwin_data_reg;
  reg                  rwin_wait_reg;
  reg                  rwin_queued_reg;
  reg                  rwin_bank_reg;
  reg  [WIN_SEL_W-1:0] rwin_sel_reg;
  reg                  win_valid_reg;
  reg                  win_write_reg;
  reg                  win_bank_reg;
  reg  [WIN_SEL_W-1:0] win_sel_reg;
  reg  [   DATA_W-1:0] win_wdata_reg;
  wire                 rwin_start;
  wire                 rwin_done;
  wire                 win_answer = win_valid_reg && win_done;
  wire                 wwin_start = wwin_queued_reg && !win_valid_reg;
  wire                 rd_window_forward;
  wire [WIN_SEL_W-1:0] rd_window_sel;

  assign rwin_start = rwin_queued_reg && !win_valid_reg && !wwin_queued_reg;
  assign wwin_done  = win_answer && win_write_reg;
  assign rwin_done  = win_answer && !win_write_reg;

  // Bits 31:16 of a slope word are not stored
  localparam [DATA_W-1:0] SLOPE_MASK = (1 << `HX_BEAM_SLOPE_W) - 1;

  function [DATA_W-1:0] window_word;
    input [DATA_W-1:0] value;
    input slope;
    begin
      window_word = slope ? (value & SLOPE_MASK) : value;
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      wwin_wait_reg   <= 1'b0;
      wwin_queued_reg <= 1'b0;
      rwin_wait_reg   <= 1'b0;
      rwin_queued_reg <= 1'b0;
      win_valid_reg   <= 1'b0;
      win_write_reg   <= 1'b0;
    end else begin
      if (window_forward) begin
        wwin_wait_reg   <= 1'b1;
        wwin_queued_reg <= 1'b1;
      end else if (wwin_start) begin
        wwin_queued_reg <= 1'b0;
      end else if (wwin_done) begin
        wwin_wait_reg <= 1'b0;
      end

      if (rd_window_forward) begin
        rwin_wait_reg   <= 1'b1;
        rwin_queued_reg <= 1'b1;
      end else if (rwin_start) begin
        rwin_queued_reg <= 1'b0;
      end else if (rwin_done) begin
        rwin_wait_reg <= 1'b0;
      end

      if (wwin_start || rwin_start) begin
        win_valid_reg <= 1'b1;
        win_write_reg <= wwin_start;
      end else if (win_answer) begin
        win_valid_reg <= 1'b0;
      end
    end
  end

  // Byte enables do not apply, since the banks take whole words
  always @(posedge clk) begin
    if (window_forward) begin
      wwin_bank_reg <= shadow_bank;
      wwin_sel_reg  <= wr_window_sel;
      wwin_data_reg <= window_word(w_data_reg, wr_window_sel[0]);
    end
    if (rd_window_forward) begin
      rwin_bank_reg <= shadow_bank;
      rwin_sel_reg  <= rd_window_sel;
    end
    if (wwin_start) begin
      win_bank_reg  <= wwin_bank_reg;
      win_sel_reg   <= wwin_sel_reg;
      win_wdata_reg <= wwin_data_reg;
    end else if (rwin_start) begin
      win_bank_reg  <= rwin_bank_reg;
      win_sel_reg   <= rwin_sel_reg;
      win_wdata_reg <= {DATA_W{1'b0}};
    end
  end

  assign win_valid = win_valid_reg;
  assign win_write = win_write_reg;
  assign win_bank  = win_bank_reg;
  assign win_beam  = win_sel_reg[1+`HX_ANT_W+:`HX_BEAM_IDX_W];
  assign win_ant   = win_sel_reg[1+:`HX_ANT_W];
  assign win_word  = win_sel_reg[0];
  assign win_wdata = win_wdata_reg;

  // Active configuration as the CONFIG register lays it out
  wire [DATA_W-1:0] active_config_value =
      ({{(DATA_W - `HX_GROUP_COUNT_W) {1'b0}}, cfg_active[`HX_CFG_GROUPS_LSB+:`HX_GROUP_COUNT_W]}
       << `HX_CONFIG_GROUPS_LSB) |
      ({{(DATA_W - `HX_INTERVAL_W) {1'b0}}, sub_intervals_active[0+:`HX_INTERVAL_W]}
       << `HX_CONFIG_INTERVAL_LSB) |
      ({{(DATA_W - 1) {1'b0}}, cfg_active[`HX_CFG_WIDTH_LSB]} << `HX_CONFIG_WIDTH_LSB) |
      ({{(DATA_W - 1) {1'b0}}, cfg_active[`HX_CFG_MODE_LSB]} << `HX_CONFIG_MODE_LSB);
  wire [DATA_W-1:0] active_ant_lo_value;
  wire [DATA_W-1:0] active_ant_hi_value;

  // Antenna masks split over two registers
  generate
    if (NUM_ANT > 32) begin : g_ant_wide
      assign ant_enable_value = {ant_hi_reg[ANT_HI_W-1:0], ant_lo_reg};
      assign tpg_ant = {tpg_ant_hi_reg[ANT_HI_W-1:0], tpg_ant_lo_reg};
      assign active_ant_lo_value = ant_enable_active[DATA_W-1:0];
      assign active_ant_hi_value = {
        {(2 * DATA_W - NUM_ANT) {1'b0}}, ant_enable_active[NUM_ANT-1:DATA_W]
      };
    end else begin : g_ant_narrow
      assign ant_enable_value = ant_lo_reg[ANT_LO_W-1:0];
      assign tpg_ant = tpg_ant_lo_reg[ANT_LO_W-1:0];
      assign active_ant_lo_value = {{(DATA_W - NUM_ANT) {1'b0}}, ant_enable_active};
      assign active_ant_hi_value = {DATA_W{1'b0}};
    end
  endgenerate

  assign region0_base = region0_reg;
  assign region1_base = region1_reg;
  assign close_timeout = timeout_reg;
  assign ahead_limit = window_reg[`HX_WINDOW_AHEAD_LIMIT_LSB+:`HX_WINDOW_AHEAD_LIMIT_W];
  assign quorum = window_reg[`HX_WINDOW_QUORUM_LSB+:`HX_WINDOW_QUORUM_W];
  assign tpg_enable = tpg_ctrl_reg[`HX_TPG_CTRL_ENABLE_LSB];
  assign tpg_pattern = tpg_ctrl_reg[`HX_TPG_CTRL_PATTERN_LSB];
  assign tpg_width = tpg_ctrl_reg[`HX_TPG_CTRL_WIDTH_LSB];
  assign tpg_groups = tpg_ctrl_reg[`HX_TPG_CTRL_GROUPS_LSB+:`HX_TPG_CTRL_GROUPS_W];
  assign tpg_period = tpg_period_reg;
  assign tpg_seed = tpg_seed_reg;
  assign tpg_t0 = tpg_t0_reg;

  // --------------------------------------------------------------------------
  // Event counters
  // --------------------------------------------------------------------------
  // Events are registered once before counting to keep the unit outputs off
  // the 32-bit increment path.
  localparam SAT_W = `HX_BEAM_SAT_COUNT_W;

  // hx_csr counts the saturated beam components and the refused window
  // writes itself, so those two event inputs are not used
  localparam [`HX_NUM_EVENTS-1:0] UNIT_EVENTS = ~((1 << `HX_EV_BEAM_SATURATED) |
                                                   (1 << `HX_EV_WINDOW_REFUSED));

  reg  [`HX_NUM_EVENTS-1:0] events_reg;
  reg  [               1:0] refusals_reg;
  reg  [         SAT_W-1:0] sat_count_reg;
  reg                       window_refused_reg;
  reg  [     `HX_SUB_W-1:0] sent_sub_reg;
  reg  [       NUM_ENG-1:0] busy_reg;
  reg                       clear_reg;
  reg  [        DATA_W-1:0] sent_count_reg     [     0:NUM_SUB-1];
  wire [`HX_NUM_EVENTS-1:0] counted;
  reg  [        DATA_W-1:0] count_reg          [0:NUM_COUNTERS-1];
  reg  [        DATA_W-1:0] busy_count_reg     [     0:NUM_ENG-1];
  reg  [        DATA_W-1:0] cycles_reg;

  always @(posedge clk) begin
    if (rst) begin
      events_reg         <= {`HX_NUM_EVENTS{1'b0}};
      refusals_reg       <= 2'd0;
      sat_count_reg      <= {SAT_W{1'b0}};
      window_refused_reg <= 1'b0;
      sent_sub_reg       <= {`HX_SUB_W{1'b0}};
      busy_reg           <= {NUM_ENG{1'b0}};
      clear_reg          <= 1'b0;
    end else begin
      events_reg         <= events & UNIT_EVENTS;
      refusals_reg       <= {1'b0, write_refusal} + {1'b0, ingest_refuse};
      sat_count_reg      <= beam_sat_count;
      window_refused_reg <= window_refusal;
      sent_sub_reg       <= integration_sent_sub;
      busy_reg           <= engine_busy;
      clear_reg          <= ctrl_clear;
    end
  end

  // Own refusals join the event 26 pulse of the units. A refused COMMIT
  // write and a late commit can meet in one cycle and are counted twice.
  assign counted = events_reg |
      ({{(`HX_NUM_EVENTS - 1) {1'b0}}, |refusals_reg} << `HX_EV_COMMIT_REFUSED) |
      ({{(`HX_NUM_EVENTS - 1) {1'b0}}, |sat_count_reg} << `HX_EV_BEAM_SATURATED) |
      ({{(`HX_NUM_EVENTS - 1) {1'b0}}, window_refused_reg} << `HX_EV_WINDOW_REFUSED);

  genvar e;
  generate
    for (e = 0; e < NUM_COUNTERS; e = e + 1) begin : g_count
      if (e == `HX_EV_COMMIT_REFUSED) begin : g_refusals
        wire [1:0] increment = {1'b0, events_reg[e]} + refusals_reg;

        always @(posedge clk) begin
          if (rst || clear_reg) begin
            count_reg[e] <= {DATA_W{1'b0}};
          end else if (counted[e]) begin
            count_reg[e] <= count_reg[e] + {{(DATA_W - 2) {1'b0}}, increment};
          end
        end
      end else if (e == `HX_EV_BEAM_SATURATED) begin : g_saturated
        always @(posedge clk) begin
          if (rst || clear_reg) begin
            count_reg[e] <= {DATA_W{1'b0}};
          end else if (counted[e]) begin
            count_reg[e] <= count_reg[e] + {{(DATA_W - SAT_W) {1'b0}}, sat_count_reg};
          end
        end
      end else begin : g_single
        always @(posedge clk) begin
          if (rst || clear_reg) begin
            count_reg[e] <= {DATA_W{1'b0}};
          end else if (counted[e]) begin
            count_reg[e] <= count_reg[e] + 1'b1;
          end
        end
      end
    end
    for (e = 0; e < NUM_SUB; e = e + 1) begin : g_sent
      always @(posedge clk) begin
        if (rst || clear_reg) begin
          sent_count_reg[e] <= {DATA_W{1'b0}};
        end else if (events_reg[`HX_EV_INTEGRATION_SENT] && (sent_sub_reg == e)) begin
          sent_count_reg[e] <= sent_count_reg[e] + 1'b1;
        end
      end
    end
    for (e = 0; e < NUM_ENG; e = e + 1) begin : g_busy
      always @(posedge clk) begin
        if (rst || clear_reg) begin
          busy_count_reg[e] <= {DATA_W{1'b0}};
        end else if (busy_reg[e]) begin
          busy_count_reg[e] <= busy_count_reg[e] + 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || clear_reg) begin
      cycles_reg <= {DATA_W{1'b0}};
    end else if (!stopped) begin
      cycles_reg <= cycles_reg + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Spectral-kurtosis status
  // --------------------------------------------------------------------------
  // The flag is registered as the events are, so a flagged antenna, its count
  // and the interrupt cause appear in one cycle.
  reg                  sk_flag_reg;
  reg  [`HX_ANT_W-1:0] sk_flag_ant_reg;
  reg  [  NUM_ANT-1:0] sk_status_reg;
  wire [  NUM_ANT-1:0] sk_status_set;
  wire [  NUM_ANT-1:0] sk_status_clear;
  wire [   DATA_W-1:0] sk_status_lo_clear = wr_sk_status_lo ? write_value : {DATA_W{1'b0}};
  wire [   DATA_W-1:0] sk_status_hi_clear = wr_sk_status_hi ? write_value : {DATA_W{1'b0}};
  wire [   DATA_W-1:0] sk_status_lo_value;
  wire [   DATA_W-1:0] sk_status_hi_value;

  genvar a;
  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_sk_set
      assign sk_status_set[a] = sk_flag_reg && (sk_flag_ant_reg == a);
    end
    if (NUM_ANT > 32) begin : g_sk_wide
      assign sk_status_clear = {sk_status_hi_clear[NUM_ANT-DATA_W-1:0], sk_status_lo_clear};
      assign sk_status_lo_value = sk_status_reg[DATA_W-1:0];
      assign sk_status_hi_value = {
        {(2 * DATA_W - NUM_ANT) {1'b0}}, sk_status_reg[NUM_ANT-1:DATA_W]
      };
    end else begin : g_sk_narrow
      assign sk_status_clear = sk_status_lo_clear[NUM_ANT-1:0];
      assign sk_status_lo_value = {{(DATA_W - NUM_ANT) {1'b0}}, sk_status_reg};
      assign sk_status_hi_value = {DATA_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      sk_flag_reg     <= 1'b0;
      sk_flag_ant_reg <= {`HX_ANT_W{1'b0}};
      sk_status_reg   <= {NUM_ANT{1'b0}};
    end else begin
      sk_flag_reg     <= sk_flag;
      sk_flag_ant_reg <= sk_flag_ant;
      sk_status_reg   <= (sk_status_reg & ~sk_status_clear) | sk_status_set;
    end
  end

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------
  localparam IRQ_W = `HX_IRQ_STATUS_BEAM_DROPPED_LSB + 1;

  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg stopped_event_reg;
  reg commit_done_reg;
  wire [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear = wr_irq_status ? write_value[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [DATA_W-1:0] irq_enable_next = merge(
      {{(DATA_W - IRQ_W) {1'b0}}, irq_enable_reg}, {{(DATA_W - IRQ_W) {1'b0}}, {IRQ_W{1'b1}}}
  );

  assign irq_set[`HX_IRQ_STATUS_INTEGRATION_SENT_LSB] = events_reg[`HX_EV_INTEGRATION_SENT];
  assign irq_set[`HX_IRQ_STATUS_FRAME_DROPPED_LSB] = events_reg[`HX_EV_FRAME_DROPPED];
  assign irq_set[`HX_IRQ_STATUS_BAD_PACKET_LSB] = |events_reg[`HX_EV_OVERLONG:`HX_EV_BAD_MAGIC];
  assign irq_set[`HX_IRQ_STATUS_SATURATION_LSB] = events_reg[`HX_EV_SATURATION];
  assign irq_set[`HX_IRQ_STATUS_STOPPED_LSB] = stopped_event_reg;
  assign irq_set[`HX_IRQ_STATUS_COMMIT_DONE_LSB] = commit_done_reg;
  assign irq_set[`HX_IRQ_STATUS_COMMIT_REFUSED_LSB] = counted[`HX_EV_COMMIT_REFUSED];
  assign irq_set[`HX_IRQ_STATUS_MEM_ERROR_LSB] = |events_reg[`HX_EV_MEM_READ_ERROR:`HX_EV_MEM_WRITE_ERROR];
  assign irq_set[`HX_IRQ_STATUS_SK_FLAGGED_LSB] = events_reg[`HX_EV_SK_FLAGGED];
  assign irq_set[`HX_IRQ_STATUS_BEAM_DROPPED_LSB] = events_reg[`HX_EV_BEAM_DROPPED];

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg    <= {IRQ_W{1'b0}};
      irq_enable_reg    <= {IRQ_W{1'b0}};
      irq_reg           <= 1'b0;
      stopped_event_reg <= 1'b0;
      commit_done_reg   <= 1'b0;
    end else begin
      stopped_event_reg <= stop_finish;
      commit_done_reg   <= commit_done;
      irq_status_reg    <= (irq_status_reg & ~irq_clear) | irq_set;
      if (wr_irq_enable) irq_enable_reg <= irq_enable_next[IRQ_W-1:0];
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  assign irq = irq_reg;

  // --------------------------------------------------------------------------
  // Read channel
  // --------------------------------------------------------------------------
  reg                        rvalid_reg;
  reg  [         DATA_W-1:0] rdata_reg;
  reg  [                1:0] rresp_reg;
  reg  [         DATA_W-1:0] read_value;
  reg                        read_hit;

  wire                       ar_take = s_axil_arvalid && s_axil_arready;
  wire [`HX_AXIL_ADDR_W-1:0] rd_addr = {s_axil_araddr[`HX_AXIL_ADDR_W-1:2], 2'b00};
  wire [`HX_AXIL_ADDR_W-1:0] count_offset = rd_addr - COUNT_BASE;
  wire [`HX_AXIL_ADDR_W-1:0] busy_offset = rd_addr - BUSY_BASE;
  wire [`HX_AXIL_ADDR_W-3:0] count_index = count_offset[`HX_AXIL_ADDR_W-1:2];
  wire [`HX_AXIL_ADDR_W-3:0] busy_index = busy_offset[`HX_AXIL_ADDR_W-1:2];
  wire [`HX_AXIL_ADDR_W-1:0] sub_offset = rd_addr - SUB_CONFIG_BASE;
  wire [`HX_AXIL_ADDR_W-3:0] sub_index = sub_offset[`HX_AXIL_ADDR_W-1:2];
  wire [`HX_AXIL_ADDR_W-1:0] sk_offset = rd_addr - SK_WINDOW_BASE;
  wire [`HX_AXIL_ADDR_W-3:0] sk_index = sk_offset[`HX_AXIL_ADDR_W-1:2];
  wire [`HX_AXIL_ADDR_W-1:0] index_offset = rd_addr - INDEX_BASE;
  wire [`HX_AXIL_ADDR_W-3:0] index_index = index_offset[`HX_AXIL_ADDR_W-1:2];
  wire [         DATA_W-1:0] status_value;
  wire                       rd_window_addr = (rd_addr >= WINDOW_BASE);
  wire                       rd_window_built;

  assign rd_window_sel = rd_addr[2+:WIN_SEL_W];
  assign rd_window_built = ({1'b0, rd_window_sel[1+:`HX_ANT_W]} < ANT_LIMIT);
  assign rd_window_forward = ar_take && rd_window_addr && rd_window_built;

  assign status_value =
      ({{(DATA_W - 1) {1'b0}}, commit_refused_reg} << `HX_STATUS_COMMIT_REFUSED_LSB) |
      ({{(DATA_W - 1) {1'b0}}, config_error_reg} << `HX_STATUS_CONFIG_ERROR_LSB) |
      ({{(DATA_W - 2) {1'b0}}, record_state[`HX_REGION_STATE_W+:`HX_REGION_STATE_W]}
       << `HX_STATUS_RECORD1_STATE_LSB) |
      ({{(DATA_W - 2) {1'b0}}, record_state[0+:`HX_REGION_STATE_W]}
       << `HX_STATUS_RECORD0_STATE_LSB) |
      ({{(DATA_W - 1) {1'b0}}, commit_pending} << `HX_STATUS_COMMIT_PENDING_LSB) |
      ({{(DATA_W - 1) {1'b0}}, sweep_busy} << `HX_STATUS_SWEEP_BUSY_LSB) |
      ({{(DATA_W - 2) {1'b0}}, run_state_reg} << `HX_STATUS_RUN_STATE_LSB);

  // SUB_CONFIG, ACTIVE_SUB and SUB_SENT as twelve words from SUB_CONFIG0
  localparam SUB_WORDS = 3 * NUM_SUB;
  wire sub_hit = (sub_index < SUB_WORDS);
  wire [`HX_SUB_W-1:0] sub_select = sub_index[`HX_SUB_W-1:0];
  wire [DATA_W-1:0] active_sub_value =
      ({{(DATA_W - INTERVAL_W) {1'b0}}, sub_intervals_active[INTERVAL_W*sub_select+:INTERVAL_W]}
       << `HX_ACTIVE_SUB0_INTERVAL_LSB) |
      ({{(DATA_W - BLOCKS) {1'b0}}, sub_blocks_active[BLOCKS*sub_select+:BLOCKS]}
       << `HX_ACTIVE_SUB0_BLOCKS_LSB);
  reg [DATA_W-1:0] sub_value;

  always @(*) begin
    case (sub_index[`HX_SUB_W+:2])
      2'd0:    sub_value = sub_config_value[sub_select];
      2'd1:    sub_value = active_sub_value;
      default: sub_value = sent_count_reg[sub_select];
    endcase
  end

  // SK_WINDOW and ACTIVE_SK_WINDOW as eight words from SK_WINDOW0
  wire sk_window_hit = (sk_index < 2 * NUM_SUB);
  wire [`HX_SUB_W-1:0] sk_select = sk_index[`HX_SUB_W-1:0];
  wire [DATA_W-1:0] sk_window_value = sk_index[`HX_SUB_W] ?
      sk_windows_active[SK_WINDOW_W*sk_select+:SK_WINDOW_W] :
      sk_windows_reg[SK_WINDOW_W*sk_select+:SK_WINDOW_W];

  // WALSH_INDEX and ACTIVE_WALSH_INDEX as 32 words from WALSH_INDEX0
  wire index_hit = (index_index < 2 * INDEX_WORDS);
  wire [INDEX_SEL_W-1:0] index_select = index_index[INDEX_SEL_W-1:0];
  wire [DATA_W-1:0] index_value = index_index[INDEX_SEL_W] ? active_index_value[index_select] :
      index_word_value[index_select];

  // Walsh settings in force as WALSH_CTRL and WALSH_OFFSET lay them out
  wire [DATA_W-1:0] active_walsh_ctrl_value =
      ({{(DATA_W - `HX_WALSH_BLANK_W) {1'b0}}, walsh_active[`HX_WALSH_BLANK_LSB+:`HX_WALSH_BLANK_W]}
       << `HX_WALSH_CTRL_BLANK_LSB) |
      ({{(DATA_W - `HX_WALSH_STEP_W) {1'b0}}, walsh_active[`HX_WALSH_STEP_LSB+:`HX_WALSH_STEP_W]}
       << `HX_WALSH_CTRL_STEP_LSB) |
      ({{(DATA_W - 1) {1'b0}}, walsh_active[`HX_WALSH_ENABLE_LSB]} << `HX_WALSH_CTRL_ENABLE_LSB);
  wire [DATA_W-1:0] active_walsh_offset_value = {
    {(DATA_W - `HX_WALSH_OFFSET_W) {1'b0}}, walsh_active[`HX_WALSH_OFFSET_LSB+:`HX_WALSH_OFFSET_W]
  } << `HX_WALSH_OFFSET_OFFSET_LSB;
  wire [DATA_W-1:0] commit_tc_value = commit_pending ? commit_tc : {DATA_W{1'b0}};
  wire [DATA_W-1:0] active_beam_value = {{(DATA_W - `HX_BEAM_W) {1'b0}}, beam_active};
  wire [DATA_W-1:0] beam_status_value =
      ({{(DATA_W - 1) {1'b0}}, bank_frames[1]} << `HX_BEAM_STATUS_BANK1_FRAMES_LSB) |
      ({{(DATA_W - 1) {1'b0}}, bank_frames[0]} << `HX_BEAM_STATUS_BANK0_FRAMES_LSB) |
      ({{(DATA_W - 1) {1'b0}}, shadow_busy} << `HX_BEAM_STATUS_SHADOW_BUSY_LSB) |
      ({{(DATA_W - 1) {1'b0}}, shadow_bank} << `HX_BEAM_STATUS_SHADOW_BANK_LSB);

  wire count_hit = (count_index < NUM_COUNTERS);
  wire busy_hit = (busy_index < MAX_ENG);
  wire busy_built = (busy_index < NUM_ENG);
  wire [DATA_W-1:0] count_value = count_reg[count_index[COUNT_SEL_W-1:0]];
  wire [DATA_W-1:0] busy_value = busy_count_reg[busy_index[BUSY_SEL_W-1:0]];

  always @(*) begin
    read_value = {DATA_W{1'b0}};
    read_hit   = 1'b1;
    case (rd_addr)
      `HX_REG_ID: read_value = ID_VALUE;
      `HX_REG_BUILD: read_value = BUILD_VALUE;
      `HX_REG_CTRL: read_value = {DATA_W{1'b0}};
      `HX_REG_STATUS: read_value = status_value;
      `HX_REG_CONFIG: read_value = config_reg;
      `HX_REG_ANT_ENABLE_LO: read_value = ant_lo_reg;
      `HX_REG_ANT_ENABLE_HI: read_value = ant_hi_reg;
      `HX_REG_ACTIVE_CONFIG: read_value = active_config_value;
      `HX_REG_ACTIVE_ANT_LO: read_value = active_ant_lo_value;
      `HX_REG_ACTIVE_ANT_HI: read_value = active_ant_hi_value;
      `HX_REG_REGION0_BASE: read_value = region0_reg;
      `HX_REG_REGION1_BASE: read_value = region1_reg;
      `HX_REG_CLOSE_TIMEOUT: read_value = timeout_reg;
      `HX_REG_WINDOW: read_value = window_reg;
      `HX_REG_TPG_CTRL: read_value = tpg_ctrl_reg;
      `HX_REG_TPG_PERIOD: read_value = tpg_period_reg;
      `HX_REG_TPG_SEED: read_value = tpg_seed_reg;
      `HX_REG_TPG_T0: read_value = tpg_t0_reg;
      `HX_REG_TPG_ANT_LO: read_value = tpg_ant_lo_reg;
      `HX_REG_TPG_ANT_HI: read_value = tpg_ant_hi_reg;
      `HX_REG_IRQ_STATUS: read_value = {{(DATA_W - IRQ_W) {1'b0}}, irq_status_reg};
      `HX_REG_IRQ_ENABLE: read_value = {{(DATA_W - IRQ_W) {1'b0}}, irq_enable_reg};
      `HX_REG_CYCLES: read_value = cycles_reg;
      `HX_REG_RECORD_STATE: read_value = {{(DATA_W - 2 * `HX_NUM_RECORDS) {1'b0}}, record_state};
      `HX_REG_SK_ENABLE: read_value = {{(DATA_W - NUM_SUB) {1'b0}}, sk_enable_reg};
      `HX_REG_SK_STATUS_LO: read_value = sk_status_lo_value;
      `HX_REG_SK_STATUS_HI: read_value = sk_status_hi_value;
      `HX_REG_WALSH_CTRL: read_value = walsh_ctrl_reg;
      `HX_REG_WALSH_OFFSET: read_value = walsh_offset_reg;
      `HX_REG_COMMIT_TIME: read_value = commit_time_reg;
      `HX_REG_COMMIT_TC: read_value = commit_tc_value;
      `HX_REG_BEAM_STATUS: read_value = beam_status_value;
      `HX_REG_BEAM_CTRL: read_value = beam_ctrl_reg;
      `HX_REG_ACTIVE_BEAM_CTRL: read_value = active_beam_value;
      default: begin
        if (rd_window_addr) begin
          read_value = {DATA_W{1'b0}};
        end else if (sub_hit) begin
          read_value = sub_value;
        end else if (rd_addr == `HX_REG_ACTIVE_SK_ENABLE) begin
          read_value = {{(DATA_W - NUM_SUB) {1'b0}}, sk_enable_active};
        end else if (rd_addr == `HX_REG_ACTIVE_WALSH_CTRL) begin
          read_value = active_walsh_ctrl_value;
        end else if (rd_addr == `HX_REG_ACTIVE_WALSH_OFFSET) begin
          read_value = active_walsh_offset_value;
        end else if (index_hit) begin
          read_value = index_value;
        end else if (sk_window_hit) begin
          read_value = sk_window_value;
        end else if (count_hit) begin
          read_value = count_value;
        end else if (busy_hit) begin
          read_value = busy_built ? busy_value : {DATA_W{1'b0}};
        end else begin
          read_hit = 1'b0;
        end
      end
    endcase
  end

  assign s_axil_arready = !rst && !rvalid_reg && !rwin_wait_reg;
  assign s_axil_rvalid  = rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  always @(posedge clk) begin
    if (rst) begin
      rvalid_reg <= 1'b0;
      rdata_reg  <= {DATA_W{1'b0}};
      rresp_reg  <= RESP_OKAY;
    end else if (ar_take) begin
      rvalid_reg <= !rd_window_forward;
      rdata_reg  <= read_value;
      rresp_reg  <= read_hit ? RESP_OKAY : RESP_SLVERR;
    end else if (rwin_done) begin
      rvalid_reg <= 1'b1;
      rdata_reg  <= window_word(win_rdata, win_sel_reg[0]);
      rresp_reg  <= RESP_OKAY;
    end else if (rvalid_reg && s_axil_rready) begin
      rvalid_reg <= 1'b0;
    end
  end

  // Protection bits and byte offsets carry no meaning here
  wire unused_bits = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0],
                       irq_enable_next[DATA_W-1:IRQ_W], count_offset[1:0], busy_offset[1:0],
                       sub_offset[1:0], wr_sub_offset, sub_config_next, sk_offset[1:0],
                       wr_sk_offset, sk_enable_next, sk_status_hi_clear, sk_status_lo_clear,
                       index_offset[1:0], wr_index_offset, beam_ctrl_next[DATA_W-1:BEAM_CTRL_W],
                       events[`HX_EV_WINDOW_REFUSED:`HX_EV_BEAM_SATURATED],
                       cfg_active[`HX_CFG_INTERVAL_LSB+:`HX_INTERVAL_W]};

endmodule
