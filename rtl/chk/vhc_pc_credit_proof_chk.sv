// Output reservation proof checker

module vhc_pc_credit_proof_chk
  import vhc_pc_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_axis_tready,
    input logic                              frame_predict_valid,
    input pc_kind_e                          frame_predict_kind,
    input logic     [       PC_CREDIT_W-1:0] frame_credits,
    input logic                              frame_pending_header,
    input logic     [   PC_WORD_COUNT_W-1:0] pack_egress_word_count,
    input logic     [   PC_WORD_COUNT_W-1:0] pack_egress_release,
    input logic     [PC_CREDIT_RETURN_W-1:0] egress_frame_credit_return,
    input logic                              m_axis_tvalid,
    input logic                              m_axis_tready
);

  localparam int unsigned TOTAL_W = 32;

  // Arm after the second clock edge in reset
  // Simulation starts from random state, and a flop whose reset was already low at time
  // zero only resets at the first clock edge, so nothing is checked before the edge after it.
  logic reset_armed;
  logic reset_seen;
  logic checks_off;

  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  logic [TOTAL_W-1:0] item_reserve;
  logic [TOTAL_W-1:0] pipeline_reserve;
  logic [TOTAL_W-1:0] words_held;
  logic [TOTAL_W-1:0] outstanding;

  // Count reservations between the frame unit and the packer, and words in the output buffer
  assign item_reserve = !frame_predict_valid ? '0
      : (frame_predict_kind == PC_KIND_TRAILER) ? PC_RESERVE_TRAILER
      : PC_RESERVE_BEAT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipeline_reserve <= '0;
      words_held       <= '0;
    end else begin
      pipeline_reserve <= pipeline_reserve + item_reserve - TOTAL_W'(pack_egress_release);
      words_held <= words_held + TOTAL_W'(pack_egress_word_count)
          - TOTAL_W'(m_axis_tvalid && m_axis_tready);
    end
  end

  assign outstanding = item_reserve + pipeline_reserve + words_held
      + TOTAL_W'(egress_frame_credit_return);

  // Credits are conserved
  credits_conserved :
  assert property (@(posedge clk) disable iff (checks_off)
      TOTAL_W'(frame_credits) + outstanding == PC_CREDITS);

  credits_in_range :
  assert property (@(posedge clk) disable iff (checks_off) frame_credits <= PC_CREDIT_W'(PC_CREDITS));

  // Frame unit never spends credit it lacks
  ready_covers_trailer :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axis_tready |-> frame_credits >= PC_CREDIT_W'(PC_RESERVE_MAX) && !frame_pending_header);

  item_kind_known :
  assert property (@(posedge clk) disable iff (checks_off)
      frame_predict_valid |-> frame_predict_kind inside {PC_KIND_HEADER, PC_KIND_SAMPLE, PC_KIND_TRAILER});

endmodule
