// Output FIFO and stream

module vhc_egress
  import vhc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      correct_egress_valid,
    // The channel number is not sent on the output
    // verilator lint_off UNUSEDSIGNAL
    input  out_beat_t correct_egress_beat,
    // verilator lint_on UNUSEDSIGNAL
    output logic      egress_correct_credit,

    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [AXIS_W-1:0] m_axis_tdata,
    output logic              m_axis_tuser,
    output logic              m_axis_tlast,

    output events_t egress_ctrl_events,
    output logic    egress_ctrl_empty
);

  typedef struct packed {
    beat_kind_e  kind;
    logic [31:0] data;
  } queued_beat_t;

  localparam int unsigned BEAT_W = $bits(queued_beat_t);
  localparam int unsigned COUNT_W = $clog2(EGRESS_FIFO_DEPTH) + 1;

  // Credits keep the queue from filling, so push ready is read by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                       fifo_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                       fifo_pop_valid;
  logic                       fifo_pop_ready;
  logic         [ BEAT_W-1:0] fifo_pop_data;
  logic         [COUNT_W-1:0] fifo_count;
  queued_beat_t               tail_beat;
  queued_beat_t               head_beat;
  logic                       axis_load;
  logic                       axis_handshake;
  logic                       view_out;

  // Queue beats from the datapath
  assign tail_beat = '{kind: correct_egress_beat.kind, data: correct_egress_beat.data};

  vhc_fifo #(
      .DEPTH  (EGRESS_FIFO_DEPTH),
      .WIDTH  (BEAT_W),
      .USE_RAM(1'b1)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(correct_egress_valid),
      .push_ready(fifo_push_ready),
      .push_data (tail_beat),
      .pop_valid (fifo_pop_valid),
      .pop_ready (fifo_pop_ready),
      .pop_data  (fifo_pop_data),
      .count     (fifo_count)
  );

  // Load output register when it empties or drains
  assign head_beat      = queued_beat_t'(fifo_pop_data);
  assign fifo_pop_ready = !m_axis_tvalid || m_axis_tready;
  assign axis_load      = fifo_pop_ready && fifo_pop_valid;
  assign axis_handshake = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
    end else if (fifo_pop_ready) begin
      m_axis_tvalid <= fifo_pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (axis_load) begin
      m_axis_tdata <= head_beat.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tuser <= 1'b0;
      m_axis_tlast <= 1'b0;
    end else if (axis_load) begin
      m_axis_tuser <= head_beat.kind == BEAT_HEADER;
      m_axis_tlast <= head_beat.kind == BEAT_TRAILER;
    end
  end

  // Return a credit per handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_correct_credit <= 1'b0;
      view_out              <= 1'b0;
    end else begin
      egress_correct_credit <= axis_handshake;
      view_out              <= axis_handshake && m_axis_tlast;
    end
  end

  // Report events and state
  always_comb begin
    egress_ctrl_events = '0;
    egress_ctrl_events.view_out = view_out;
  end

  assign egress_ctrl_empty = (fifo_count == '0) && !m_axis_tvalid;

endmodule
