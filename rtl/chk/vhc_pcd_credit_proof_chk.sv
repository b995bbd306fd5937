// Photon-counting credit proof checker

module vhc_pcd_credit_proof_chk
  import vhc_pcd_pkg::*;
#(
    localparam int unsigned FIFO_COUNT_W = $clog2(PCD_STENCIL_FIFO_DEPTH) + 1,
    localparam int unsigned OUT_COUNT_W  = $clog2(PCD_OUT_FIFO_DEPTH) + 1,
    localparam int unsigned CREDIT_A_W   = $clog2(PCD_STENCIL_FIFO_DEPTH + 1),
    localparam int unsigned CREDIT_B_W   = $clog2(PCD_OUT_FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Credit A: ingest's counter, items built, stencil FIFO and pops
    input logic [  CREDIT_A_W-1:0] ingest_credits,
    input logic                    ingest_send,
    input logic                    repair_stencil_valid,
    input logic                    stencil_fifo_push_ready,
    input logic [FIFO_COUNT_W-1:0] stencil_fifo_count,
    input logic                    stencil_ingest_credit,

    // Credit B: stencil's counter and issues, output FIFO and returns
    input logic [ CREDIT_B_W-1:0] stencil_credit_count,
    input logic                   stencil_issue,
    input logic                   matrix_egress_valid,
    input logic                   egress_beat_valid_s1,
    input logic [OUT_COUNT_W-1:0] egress_data_count,
    input logic                   egress_data_push_ready,
    input logic                   egress_frame_push_ready,
    input logic                   m_axis_tvalid,
    input logic                   egress_stencil_credit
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

  logic [TOTAL_W-1:0] pending_a;
  logic [TOTAL_W-1:0] pending_b;
  logic [TOTAL_W-1:0] held_b;

  // Count items between ingest and the stencil, and between the stencil and the output FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_a <= '0;
      pending_b <= '0;
    end else begin
      pending_a <= pending_a + TOTAL_W'(ingest_send) - TOTAL_W'(repair_stencil_valid);
      pending_b <= pending_b + TOTAL_W'(stencil_issue) - TOTAL_W'(matrix_egress_valid);
    end
  end

  assign held_b = TOTAL_W'(egress_beat_valid_s1) + TOTAL_W'(egress_data_count)
      + TOTAL_W'(m_axis_tvalid);

  // Credit A: ingest sends only with credit, credits are conserved, the FIFO never overflows
  send_with_credit_a :
  assert property (@(posedge clk) disable iff (checks_off) ingest_send |-> ingest_credits != '0);

  credit_a_conserved :
  assert property (@(posedge clk) disable iff (checks_off)
      TOTAL_W'(ingest_credits) + pending_a + TOTAL_W'(stencil_fifo_count)
      + TOTAL_W'(stencil_ingest_credit) == PCD_STENCIL_FIFO_DEPTH);

  stencil_fifo_within_depth :
  assert property (@(posedge clk) disable iff (checks_off)
      stencil_fifo_count <= FIFO_COUNT_W'(PCD_STENCIL_FIFO_DEPTH));

  stencil_push_never_refused :
  assert property (@(posedge clk) disable iff (checks_off)
      repair_stencil_valid |-> stencil_fifo_push_ready);

  // Credit B: the stencil issues only with credit, credits are conserved, the output FIFO never
  // overflows
  issue_with_credit_b :
  assert property (@(posedge clk) disable iff (checks_off)
      stencil_issue |-> stencil_credit_count != '0);

  credit_b_conserved :
  assert property (@(posedge clk) disable iff (checks_off)
      TOTAL_W'(stencil_credit_count) + pending_b + held_b + TOTAL_W'(egress_stencil_credit)
      == PCD_OUT_FIFO_DEPTH);

  output_fifo_within_depth :
  assert property (@(posedge clk) disable iff (checks_off)
      egress_data_count <= OUT_COUNT_W'(PCD_OUT_FIFO_DEPTH));

  output_push_never_refused :
  assert property (@(posedge clk) disable iff (checks_off)
      egress_beat_valid_s1 |-> egress_data_push_ready && egress_frame_push_ready);

endmodule
