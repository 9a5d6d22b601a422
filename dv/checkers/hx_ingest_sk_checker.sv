// ============================================================================
// hx_ingest_sk_checker.sv : spectral-kurtosis verdict timing and pair rules
// ============================================================================
`include "hx_defs.vh"

module hx_ingest_sk_checker (
    input logic                        clk,
    input logic                        rst,
    input logic                        beat_valid,
    input logic                        beat_end,
    input logic                        beat_wide,
    input logic                        judge,
    input logic                        verdict_valid,
    input logic                        verdict_pass,
    input logic [    `HX_SK_PAIRS-1:0] verdict_low,
    input logic [    `HX_SK_PAIRS-1:0] verdict_high,
    input logic [    `HX_SK_PAIRS-1:0] verdict_zero,
    // Internal stages
    input logic                        channel_done,
    input logic                        compare_valid,
    input logic                        compare_zero,
    input logic [`HX_SK_PRODUCT_W-1:0] lower_product,
    input logic [`HX_SK_PRODUCT_W-1:0] upper_product,
    input logic [`HX_SK_PRODUCT_W-1:0] target,
    input logic                        pair_valid,
    input logic                        pair_low,
    input logic                        pair_high,
    input logic                        pair_zero
);

  localparam LATENCY = `HX_SK_LATENCY;

  // State is random until a reset has been seen at two edges
  logic               reset_seen;
  logic               reset_last;
  logic               inactive;
  logic [LATENCY-1:0] end_pipe;
  logic [LATENCY-1:0] judge_pipe;
  logic               packet_end;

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

  assign inactive   = rst || !reset_seen;
  assign packet_end = beat_valid && beat_end;

  // Expected verdicts, one per packet end
  always @(posedge clk) begin
    if (rst) begin
      end_pipe <= '0;
    end else begin
      end_pipe <= {end_pipe[LATENCY-2:0], packet_end};
    end
    judge_pipe <= {judge_pipe[LATENCY-2:0], judge};
  end

  // Verdict timing
  a_verdict_latency :
  assert property (@(posedge clk) disable iff (inactive) verdict_valid == end_pipe[LATENCY-1])
  else $error("verdict_valid not exactly HX_SK_LATENCY cycles after beat_end");

  a_one_pending :
  assert property (@(posedge clk) disable iff (inactive) $countones(end_pipe) <= 1)
  else $error("more than one verdict pending");

  // Verdict value
  a_pass_unjudged :
  assert property (@(posedge clk) disable iff (inactive)
      verdict_valid && !judge_pipe[LATENCY-1] |-> verdict_pass)
  else $error("packet not judged but verdict_pass low");

  a_pass_pairs :
  assert property (@(posedge clk) disable iff (inactive)
      verdict_valid && judge_pipe[LATENCY-1] |->
      verdict_pass == !(|{verdict_low, verdict_high, verdict_zero}))
  else $error("verdict_pass disagrees with the pair vectors");

  // The channel hold and the capture are reused no sooner than eight cycles
  // after a channel ends, which the shared evaluation relies on.
  a_channel_spacing :
  assert property (@(posedge clk) disable iff (inactive) channel_done |=> !channel_done [* 7])
  else $error("channel ends closer than eight cycles");

  // Pair outcomes
  c_pair_low :
  cover property (@(posedge clk) disable iff (inactive) pair_valid && pair_low);
  c_pair_high :
  cover property (@(posedge clk) disable iff (inactive) pair_valid && pair_high);
  c_pair_zero :
  cover property (@(posedge clk) disable iff (inactive) pair_valid && pair_zero);
  c_lower_equal :
  cover property (@(posedge clk) disable iff (inactive)
      compare_valid && !compare_zero && lower_product == target);
  c_upper_equal :
  cover property (@(posedge clk) disable iff (inactive)
      compare_valid && !compare_zero && upper_product == target);

  // Packets
  c_back_to_back :
  cover property (@(posedge clk) disable iff (inactive) packet_end ##[1:2] beat_valid);
  c_wide_packet :
  cover property (@(posedge clk) disable iff (inactive) packet_end && beat_wide);
  c_verdict_fail :
  cover property (@(posedge clk) disable iff (inactive) verdict_valid && !verdict_pass);

endmodule
