// Photon-counting output FIFO order proof checker

module vhc_pcd_egress_proof_chk
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned FIFO_COUNT_W = 10
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             matrix_egress_valid,
    // Only the fields that form a beat are read
    // verilator lint_off UNUSEDSIGNAL
    input pcd_out_item_t                                    matrix_egress_item,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [    PCD_SETS-1:0][PCD_WORD_W-1:0] table_egress_table_id,
    input logic                                             m_axis_tvalid,
    input logic                                             m_axis_tready,
    input logic          [   PCD_OUT_W-1:0]                 m_axis_tdata,
    input logic                                             m_axis_tuser,
    input logic                                             m_axis_tlast,
    input logic                                             beat_valid_s1,
    input logic                                             data_push_ready,
    input logic                                             frame_push_ready,
    input logic          [FIFO_COUNT_W-1:0]                 data_count,
    input logic          [FIFO_COUNT_W-1:0]                 frame_count
);

  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned QUEUE_DEPTH = 2 * PCD_OUT_FIFO_DEPTH;
  localparam int unsigned QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);

  // Output beat as the output stream's field table forms it
  typedef struct packed {
    logic                 user;
    logic                 last;
    logic [PCD_OUT_W-1:0] data;
  } beat_t;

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

  logic                   handshake;
  logic  [   TOTAL_W-1:0] arrived_total;
  logic  [   TOTAL_W-1:0] sent_total;
  logic  [   TOTAL_W-1:0] held;
  logic  [PCD_WORD_W-1:0] last_view;
  beat_t                  expected;
  beat_t                  queue         [QUEUE_DEPTH];
  beat_t                  queue_head;

  assign handshake = m_axis_tvalid && m_axis_tready;
  assign held = arrived_total - sent_total;

  // Form the expected beat of an arriving item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_view <= '0;
    end else if (matrix_egress_valid && (matrix_egress_item.view.kind == PCD_KIND_HEADER)) begin
      last_view <= matrix_egress_item.data[PCD_WORD_W-1:0];
    end
  end

  always_comb begin
    expected = '0;
    expected.user = matrix_egress_item.view.kind == PCD_KIND_HEADER;
    expected.last = matrix_egress_item.view.kind == PCD_KIND_TRAILER;
    if (matrix_egress_item.view.kind == PCD_KIND_HEADER) begin
      expected.data[63:0]   = matrix_egress_item.data;
      expected.data[79:64]  = matrix_egress_item.view.row_len;
      expected.data[95:80]  = matrix_egress_item.view.num_rows;
      expected.data[127:96] = table_egress_table_id[matrix_egress_item.view.set];
    end else if (matrix_egress_item.view.kind == PCD_KIND_TRAILER) begin
      expected.data[7:0]    = matrix_egress_item.view.status;
      expected.data[63:32]  = matrix_egress_item.data[31:0];
      expected.data[95:64]  = matrix_egress_item.data[63:32];
      expected.data[127:96] = last_view;
    end else begin
      for (int b = 0; b < PCD_THRESHOLDS; b++) begin
        expected.data[24*b+:24] = matrix_egress_item.y[b];
      end
      expected.data[111:96]  = matrix_egress_item.raw_count;
      expected.data[127:112] = matrix_egress_item.flags;
    end
  end

  // Keep every beat held, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_total <= '0;
      sent_total    <= '0;
    end else begin
      arrived_total <= arrived_total + TOTAL_W'(matrix_egress_valid);
      sent_total    <= sent_total + TOTAL_W'(handshake);
    end
  end

  always_ff @(posedge clk) begin
    if (matrix_egress_valid) begin
      queue[arrived_total[QUEUE_ADDR_W-1:0]] <= expected;
    end
  end

  assign queue_head = queue[sent_total[QUEUE_ADDR_W-1:0]];

  // The output FIFO never overflows, and its framing queue keeps step
  beats_accounted :
  assert property (@(posedge clk) disable iff (checks_off)
      held == TOTAL_W'(beat_valid_s1) + TOTAL_W'(data_count) + TOTAL_W'(m_axis_tvalid));

  fifo_within_depth :
  assert property (@(posedge clk) disable iff (checks_off)
      data_count <= FIFO_COUNT_W'(PCD_OUT_FIFO_DEPTH));

  framing_in_step :
  assert property (@(posedge clk) disable iff (checks_off) frame_count == data_count);

  push_never_refused :
  assert property (@(posedge clk) disable iff (checks_off)
      beat_valid_s1 |-> data_push_ready && frame_push_ready);

  // Every item leaves exactly once, in order, as its beat
  beat_after_item :
  assert property (@(posedge clk) disable iff (checks_off) handshake |-> held != '0);

  beat_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      handshake |-> m_axis_tdata == queue_head.data && m_axis_tuser == queue_head.user
      && m_axis_tlast == queue_head.last);

endmodule
