// ============================================================================
// hx_defs.vh : shared widths, fields and codes of Holbrook-XENG
// ============================================================================
`ifndef HX_DEFS_VH
`define HX_DEFS_VH

// ----------------------------------------------------------------------------
// Builds
// ----------------------------------------------------------------------------
`define HX_LARGE_NUM_ANT       64
`define HX_LARGE_NUM_ENG       4
`define HX_SMALL_NUM_ANT       32
`define HX_SMALL_NUM_ENG       1

`ifdef HX_BUILD_SMALL
`define HX_BUILD_NUM_ANT       `HX_SMALL_NUM_ANT
`define HX_BUILD_NUM_ENG       `HX_SMALL_NUM_ENG
`else
`define HX_BUILD_NUM_ANT       `HX_LARGE_NUM_ANT
`define HX_BUILD_NUM_ENG       `HX_LARGE_NUM_ENG
`endif

`define HX_MAX_ANT             64
`define HX_ANT_W               6
`define HX_POLS                2
`define HX_SIG_PER_BLOCK       16

// ----------------------------------------------------------------------------
// Subarrays and blocks
// ----------------------------------------------------------------------------
// A block is 8 antennas (16 signals, one full-polarization tile block). Masks
// are 8 bits in both builds; bits at or above NUM_ANT / 8 name missing blocks.
`define HX_ANT_PER_BLOCK       8
`define HX_LARGE_NUM_BLOCKS    8
`define HX_SMALL_NUM_BLOCKS    4
`define HX_MAX_BLOCKS          8
`define HX_BLOCK_W             3
`define HX_NUM_SUB             4
`define HX_SUB_W               2
`define HX_SUB_MASKS_W         32
`define HX_SUB_INTERVALS_W     16
`define HX_NUM_RECORDS         8
`define HX_RECORD_W            3
`define HX_LARGE_PAIRS         36
`define HX_SMALL_PAIRS         10
`define HX_PAIR_W              6

// ----------------------------------------------------------------------------
// Frames, channels and samples
// ----------------------------------------------------------------------------
`define HX_CH_PER_FRAME        4
`define HX_CH_W                2
`define HX_TIMES_PER_FRAME     256
`define HX_TIME_W              8
`define HX_MAX_GROUPS          256
`define HX_GROUP_W             8
`define HX_GROUP_COUNT_W       9
`define HX_T_W                 32
`define HX_INTERVAL_W          4
`define HX_MAX_INTERVAL        10
`define HX_FRAME_COUNT_W       11

// Sample formats (4-bit sample: real in [7:4], imaginary in [3:0])
`define HX_NIBBLE_W            4
`define HX_OPERAND_W           5
`define HX_SAMPLE4_W           8
`define HX_SAMPLE8_W           16
`define HX_PASSES_8BIT         4

// Width codes (input header, configuration, output header)
`define HX_WIDTH_4BIT          1'b0
`define HX_WIDTH_8BIT          1'b1

// Mode codes
`define HX_MODE_FULL           1'b0
`define HX_MODE_PARALLEL       1'b1

// Per-sample shift of an 8-bit pass (added product scaled by 2^(4*code))
`define HX_SHIFT_W             2
`define HX_SHIFT_0             2'd0
`define HX_SHIFT_4             2'd1
`define HX_SHIFT_8             2'd2

// ----------------------------------------------------------------------------
// Streams
// ----------------------------------------------------------------------------
`define HX_AXIS_W              512
`define HX_AXIS_KEEP_W         64
`define HX_BEAT_BYTES          64

// Input packet header (beat 0)
`define HX_IN_MAGIC            32'h4858_4E47
`define HX_IN_VERSION          8'h01
`define HX_IN_MAGIC_LSB        0
`define HX_IN_MAGIC_W          32
`define HX_IN_VERSION_LSB      32
`define HX_IN_VERSION_W        8
`define HX_IN_WIDTH_LSB        40
`define HX_IN_WIDTH_W          8
`define HX_IN_ANT_LSB          48
`define HX_IN_ANT_W            8
`define HX_IN_GROUP_LSB        64
`define HX_IN_GROUP_W          16
`define HX_IN_LENGTH_LSB       80
`define HX_IN_LENGTH_W         16
`define HX_IN_T_LSB            96
`define HX_IN_T_W              32

// Payload sizes
`define HX_PAYLOAD4_BYTES      2048
`define HX_PAYLOAD8_BYTES      4096
`define HX_PAYLOAD4_BEATS      32
`define HX_PAYLOAD8_BEATS      64
`define HX_BEATS4_PER_CH       8
`define HX_BEATS8_PER_CH       16
`define HX_TIMES4_PER_BEAT     32
`define HX_TIMES8_PER_BEAT     16

// Output packet header (beat 0 of data and weight packets)
`define HX_OUT_MAGIC           32'h4858_4F55
`define HX_OUT_VERSION         8'h03
`define HX_OUT_TYPE_DATA       8'h00
`define HX_OUT_TYPE_WEIGHT     8'h01
`define HX_OUT_MAGIC_LSB       0
`define HX_OUT_MAGIC_W         32
`define HX_OUT_VERSION_LSB     32
`define HX_OUT_VERSION_W       8
`define HX_OUT_TYPE_LSB        40
`define HX_OUT_TYPE_W          8
`define HX_OUT_MODE_LSB        48
`define HX_OUT_WIDTH_LSB       49
`define HX_OUT_SAT_LSB         50
`define HX_OUT_PARTIAL_LSB     51
`define HX_OUT_ERROR_LSB       52
`define HX_OUT_WALSH_LSB       53
`define HX_OUT_INTERVAL_LSB    56
`define HX_OUT_INTERVAL_W      4
`define HX_OUT_GROUP_LSB       64
`define HX_OUT_GROUP_W         16
`define HX_OUT_GCOUNT_LSB      80
`define HX_OUT_GCOUNT_W        16
`define HX_OUT_INDEX_LSB       96
`define HX_OUT_INDEX_W         32
`define HX_OUT_START_T_LSB     128
`define HX_OUT_START_T_W       32
`define HX_OUT_FRAMES_LSB      160
`define HX_OUT_FRAMES_W        16
`define HX_OUT_TILES_LSB       176
`define HX_OUT_TILES_W         16
`define HX_OUT_BEATS_LSB       192
`define HX_OUT_BEATS_W         32
`define HX_OUT_NUM_ANT_LSB     224
`define HX_OUT_NUM_ANT_W       8
`define HX_OUT_SUB_LSB         232
`define HX_OUT_SUB_W           2
`define HX_OUT_BLOCKS_LSB      240
`define HX_OUT_BLOCKS_W        8
`define HX_OUT_STEP_LSB        256
`define HX_OUT_STEP_W          4
`define HX_OUT_BLANK_LSB       264
`define HX_OUT_BLANK_W         8

// Weight payload: 32-bit count per antenna pair, 16 per beat, one 8 x 8
// square of antennas per block pair in four beats
`define HX_WEIGHT_W            32
`define HX_WEIGHTS_PER_BEAT    16
`define HX_WEIGHT_PER_FRAME    1024
`define HX_SQUARE_COUNTS       64
`define HX_SQUARE_BEATS        4

// ----------------------------------------------------------------------------
// Tiles, cells and external memory
// ----------------------------------------------------------------------------
`define HX_TILE_DIM            16
`define HX_CELLS_PER_TILE      256
`define HX_CELL_W              8
`define HX_ACC_W               25
`define HX_LTA_W               32
`define HX_WORD_W              64
`define HX_CELLS_PER_BEAT      8
`define HX_BEATS_PER_UNIT      32
`define HX_UNIT_BYTES          2048
`define HX_TILE_W              6
`define HX_CELL_IDX_W          8
`define HX_SAT_VALUE           32'h8000_0000

`define HX_LARGE_TILES_FULL    36
`define HX_LARGE_TILES_PAR     20
`define HX_SMALL_TILES_FULL    10
`define HX_SMALL_TILES_PAR     6

// AXI4 master
`define HX_AXI_ADDR_W          32
`define HX_AXI_DATA_W          512
`define HX_AXI_STRB_W          64
`define HX_AXI_ID_W            1
`define HX_AXI_ID_RMW          1'b0
`define HX_AXI_ID_READOUT      1'b1
`define HX_AXI_SIZE_64B        3'd6
`define HX_AXI_BURST_INCR      2'b01
`define HX_AXI_RESP_OKAY       2'b00
`define HX_RMW_BURST_BEATS     8
`define HX_READOUT_BURST_BEATS 8
`define HX_REGION_ALIGN_W      12

// AXI4-Lite slave
`define HX_AXIL_ADDR_W         12
`define HX_AXIL_DATA_W         32

// ----------------------------------------------------------------------------
// Frame buffer
// ----------------------------------------------------------------------------
`define HX_NUM_SLOTS           6
`define HX_SLOT_W              3
`define HX_FTBUF_WORD_W        256
`define HX_FTBUF_DEPTH         256
`define HX_FTBUF_ADDR_W        8
`define HX_CHUNK_TIMES         16
`define HX_CHUNKS_PER_CH       16
`define HX_CHUNK_W             4
`define HX_READ_ANTS           4
`define HX_FTBUF_RD_LATENCY    2
`define HX_CHUNK8_TIMES        8
`define HX_CHUNKS8_PER_CH      32
`define HX_CHUNK8_W            5

// Slot states
`define HX_SLOT_STATE_W        2
`define HX_SLOT_FREE           2'd0
`define HX_SLOT_FILL           2'd1
`define HX_SLOT_READY          2'd2
`define HX_SLOT_COMPUTE        2'd3

// ----------------------------------------------------------------------------
// Integration halves and records
// ----------------------------------------------------------------------------
// A record is one subarray in one half, numbered 2 * subarray + half. Its
// states are the region states of release 1.0.
`define HX_NUM_REGIONS         2
`define HX_REGION_STATE_W      2
`define HX_REGION_FREE         2'd0
`define HX_REGION_ACCUM        2'd1
`define HX_REGION_CLOSING      2'd2
`define HX_REGION_READOUT      2'd3

// ----------------------------------------------------------------------------
// Frame configuration carried by every token
// ----------------------------------------------------------------------------
// {groups[8:0], interval[3:0], width, mode}; on tokens and in hx_csr the
// interval field is subarray 0's, and each record's copy holds its own
`define HX_CFG_MODE_LSB        0
`define HX_CFG_WIDTH_LSB       1
`define HX_CFG_INTERVAL_LSB    2
`define HX_CFG_GROUPS_LSB      6
`define HX_CFG_W               15

// ----------------------------------------------------------------------------
// Unit tag carried from hx_tsched through hx_tile to hx_lta
// ----------------------------------------------------------------------------
// {subarray[1:0], mode, frame_last, first, half, group[7:0], tile[5:0],
// channel[1:0]}; half and first are those of the unit's subarray record
`define HX_UTAG_CH_LSB         0
`define HX_UTAG_TILE_LSB       2
`define HX_UTAG_GROUP_LSB      8
`define HX_UTAG_REGION_LSB     16
`define HX_UTAG_FIRST_LSB      17
`define HX_UTAG_FRAME_LAST_LSB 18
`define HX_UTAG_MODE_LSB       19
`define HX_UTAG_SUB_LSB        20
`define HX_UTAG_W              22

// ----------------------------------------------------------------------------
// MAC pipeline stages of hx_tile (one gated clock each)
// ----------------------------------------------------------------------------
`define HX_STAGE_LANE          0
`define HX_STAGE_OPERAND       1
`define HX_STAGE_MULTIPLY      2
`define HX_STAGE_COMBINE       3
`define HX_STAGE_ACCUMULATE    4
`define HX_NUM_STAGES          5

// Drain tail covered by a reservation at the last pass of a unit
`define HX_DRAIN_TAIL          24
`define HX_DRAIN_TAIL_BEATS    3

// ----------------------------------------------------------------------------
// Event pulses counted by hx_csr
// ----------------------------------------------------------------------------
`define HX_EV_PKT_ACCEPTED     0
`define HX_EV_BAD_MAGIC        1
`define HX_EV_BAD_VERSION      2
`define HX_EV_BAD_WIDTH        3
`define HX_EV_BAD_ANTENNA      4
`define HX_EV_BAD_GROUP        5
`define HX_EV_BAD_LENGTH       6
`define HX_EV_BAD_KEEP         7
`define HX_EV_TRUNCATED        8
`define HX_EV_OVERLONG         9
`define HX_EV_LATE             10
`define HX_EV_DUPLICATE        11
`define HX_EV_UNANCHORED       12
`define HX_EV_DROPPED_PKT      13
`define HX_EV_STOPPED_PKT      14
`define HX_EV_FRAME_ACCEPTED   15
`define HX_EV_FRAME_DROPPED    16
`define HX_EV_FRAME_TIMEOUT    17
`define HX_EV_FRAME_INCOMPLETE 18
`define HX_EV_SATURATION       19
`define HX_EV_INTEGRATION_SENT 20
`define HX_EV_TOKEN_HELD       21
`define HX_EV_EXT_DISCARDED    22
`define HX_EV_MEM_WRITE_ERROR  23
`define HX_EV_MEM_RMW_ERROR    24
`define HX_EV_MEM_READ_ERROR   25
`define HX_EV_COMMIT_REFUSED   26
`define HX_EV_SK_FLAGGED       27
`define HX_EV_BEAM_PACKET      28
`define HX_EV_BEAM_DROPPED     29
`define HX_EV_BEAM_SATURATED   30
`define HX_EV_WINDOW_REFUSED   31
`define HX_NUM_EVENTS          32

// ----------------------------------------------------------------------------
// Spectral-kurtosis flagging at ingest
// ----------------------------------------------------------------------------
// A channel and polarization passes when L * S1^2 <= 2^20 * S2 <= U * S1^2,
// with L and U unsigned Q4.12 and S1 > 0. A window is {upper, lower}, and
// subarray s has bits 32s+31:32s of a windows bus.
`define HX_SK_THRESH_W         16
`define HX_SK_WINDOW_W         32
`define HX_SK_WINDOWS_W        128
`define HX_SK_LOWER_LSB        0
`define HX_SK_UPPER_LSB        16
`define HX_SK_SHIFT            20
`define HX_SK_POWER4_W         8
`define HX_SK_POWER8_W         16
`define HX_SK_S1_W             24
`define HX_SK_S2_W             39
`define HX_SK_PRODUCT_W        64
`define HX_SK_PAIRS            8
`define HX_SK_LOWER_RESET      16'h1800
`define HX_SK_UPPER_RESET      16'h2800

// Edges from the arrival bit write of a packet to the valid bit write of
// its verdict
`define HX_SK_LATENCY          24

// ----------------------------------------------------------------------------
// Walsh phase-switch demodulation
// ----------------------------------------------------------------------------
// Function m at step s is -1 when m & s has odd parity. Spectrum k of frame t
// has phase (256 t + k + offset) mod 2^16, step (phase >> p) mod 128, and is
// blanked when phase mod 2^p < B.
`define HX_WALSH_INDEX_W       7
`define HX_WALSH_STEPS         128
`define HX_WALSH_STEP_W        4
`define HX_WALSH_MAX_STEP      8
`define HX_WALSH_BLANK_W       8
`define HX_WALSH_OFFSET_W      16
`define HX_WALSH_PHASE_W       16

// Global fields {offset[15:0], blank[7:0], step[3:0], enable}, carried by
// tokens, frame commands and records
`define HX_WALSH_ENABLE_LSB    0
`define HX_WALSH_STEP_LSB      1
`define HX_WALSH_BLANK_LSB     5
`define HX_WALSH_OFFSET_LSB    13
`define HX_WALSH_W             29

// Weight factor K = 1024 - (B << (10 - p)), 4 to 1024
`define HX_WALSH_K_W           11

// ----------------------------------------------------------------------------
// Tied-array beams
// ----------------------------------------------------------------------------
// Beam fields {bank, shift[3] .. shift[0], enable[3:0]}, laid out as
// ACTIVE_BEAM_CTRL and carried by tokens, frame commands and the beam hand-off
`define HX_NUM_BEAMS           4
`define HX_BEAM_IDX_W          2
`define HX_BEAM_ENABLE_LSB     0
`define HX_BEAM_SHIFT_LSB      4
`define HX_BEAM_SHIFT_W        4
`define HX_BEAM_BANK_LSB       20
`define HX_BEAM_W              21
`define HX_BEAM_BANKS          2

// Weights: 8-bit gain parts per signal, 16-bit slope per antenna in 2^-16
// turns per channel, 1,024-entry phasor of 8-bit parts, 9-bit weight parts
`define HX_BEAM_GAIN_W         8
`define HX_BEAM_SLOPE_W        16
`define HX_BEAM_THETA_W        16
`define HX_BEAM_PHASOR_ENTRIES 1024
`define HX_BEAM_PHASOR_IDX_W   10
`define HX_BEAM_PHASOR_W       8
`define HX_BEAM_PHASOR_MAX     127
`define HX_BEAM_WEIGHT_W       9
`define HX_BEAM_CHANNEL_W      10

// Window word of beam b, antenna a: 0x800 + 0x200 b + 8 a + 4 w, w = 0 gains
// {Y im, Y re, X im, X re}, w = 1 slope in bits 15:0
`define HX_BEAM_WINDOW_BASE    12'h800
`define HX_BEAM_WINDOW_BEAM_W  9
`define HX_BEAM_WORD_GAINS     1'b0
`define HX_BEAM_WORD_SLOPE     1'b1

// Lanes, products and sums
`define HX_BEAM_LANES          32
`define HX_BEAM_ACC_W          23
`define HX_BEAM_OUT_W          8
`define HX_BEAM_OUT_MAX        127
`define HX_BEAM_SAT_COUNT_W    7

// Packets on m_axis_beam: header, one beat per channel, 16-time block and
// enabled beam, trailer; the FIFO holds two packets of four beams
`define HX_BEAM_BLOCKS_PER_CH  16
`define HX_BEAM_BEATS_PER_BEAM 64
`define HX_BEAM_PACKET_MAX     258
`define HX_BEAM_FIFO_BEATS     516
`define HX_BEAM_FIFO_W         10
`define HX_BEAM_SEQ_W          32

// Beam packet header (beat 0)
`define HX_BEAM_MAGIC          32'h4858_4246
`define HX_BEAM_VERSION        8'h01
`define HX_BEAM_TYPE           8'h02
`define HX_BH_MAGIC_LSB        0
`define HX_BH_VERSION_LSB      32
`define HX_BH_TYPE_LSB         40
`define HX_BH_WIDTH_LSB        48
`define HX_BH_WALSH_LSB        49
`define HX_BH_BANK_LSB         50
`define HX_BH_STEP_LSB         52
`define HX_BH_STEP_W           4
`define HX_BH_BLANK_LSB        56
`define HX_BH_BLANK_W          8
`define HX_BH_GROUP_LSB        64
`define HX_BH_GROUP_W          16
`define HX_BH_ENABLE_LSB       80
`define HX_BH_ENABLE_W         4
`define HX_BH_T_LSB            96
`define HX_BH_T_W              32
`define HX_BH_SHIFTS_LSB       128
`define HX_BH_SHIFTS_W         16
`define HX_BH_BEATS_LSB        144
`define HX_BH_BEATS_W          16
`define HX_BH_SEQ_LSB          160
`define HX_BH_SEQ_W            32
`define HX_BH_MASK_LSB         192
`define HX_BH_MASK_W           64
`define HX_BH_NUM_ANT_LSB      256
`define HX_BH_NUM_ANT_W        8

// Beam packet trailer (last beat): saturated components of beam b in bits
// 32b+31:32b, sequence number in bits 159:128
`define HX_BT_SAT_W            32
`define HX_BT_SEQ_LSB          128

`endif
