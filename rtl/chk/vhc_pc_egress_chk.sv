// Compressor output FIFO checker

module vhc_pc_egress_chk
  import vhc_pc_pkg::*;
#(
    parameter int unsigned RAM_COUNT_W      = 8,
    parameter int unsigned PREFETCH_COUNT_W = 3,
    parameter int unsigned PENDING_W        = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic         [   PC_WORD_COUNT_W-1:0] pack_egress_word_count,
    input pc_out_word_t [PC_WORDS_PER_CYCLE-1:0] pack_egress_words,
    input logic         [   PC_WORD_COUNT_W-1:0] pack_egress_release,
    input logic                                  m_axis_tvalid,
    input logic                                  m_axis_tready,
    input logic         [          PC_OUT_W-1:0] m_axis_tdata,
    input logic                                  m_axis_tuser,
    input logic                                  m_axis_tlast,
    input logic         [PC_CREDIT_RETURN_W-1:0] egress_frame_credit_return,
    input logic                                  egress_ctrl_empty,
    input logic                                  egress_ctrl_event_word_out,
    input logic                                  egress_ctrl_event_packet_out,
    input logic                                  skid_valid,
    input logic         [         PENDING_W-1:0] skid_count_next,
    input logic                                  bypass,
    input logic         [         PENDING_W-1:0] write_count,
    input logic         [       RAM_COUNT_W-1:0] ram_count,
    input logic                                  ram_read,
    input logic                                  read_valid_s1,
    input logic                                  read_valid_s2,
    input logic         [  PREFETCH_COUNT_W-1:0] prefetch_count
);

  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned SHADOW_DEPTH = 256;
  localparam int unsigned SHADOW_INDEX_W = $clog2(SHADOW_DEPTH);
  localparam int unsigned PREFETCH_DEPTH = 4;

  // Arm after the first reset
  // Simulation starts from random state, possibly with a clock edge at time zero, so nothing is
  // checked before rst_n has been seen low.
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

  logic                       axis_handshake;
  logic         [TOTAL_W-1:0] pushed_total;
  logic         [TOTAL_W-1:0] sent_total;
  logic         [TOTAL_W-1:0] released_total;
  logic         [TOTAL_W-1:0] returned_total;
  logic         [TOTAL_W-1:0] held;
  pc_out_word_t               shadow         [SHADOW_DEPTH];
  pc_out_word_t               shadow_head;

  assign axis_handshake = m_axis_tvalid && m_axis_tready;
  assign held = pushed_total - sent_total;

  // Count words and credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_total   <= '0;
      sent_total     <= '0;
      released_total <= '0;
      returned_total <= '0;
    end else begin
      pushed_total   <= pushed_total + TOTAL_W'(pack_egress_word_count);
      sent_total     <= sent_total + TOTAL_W'(axis_handshake);
      released_total <= released_total + TOTAL_W'(pack_egress_release);
      returned_total <= returned_total + TOTAL_W'(egress_frame_credit_return);
    end
  end

  // Keep a copy of every word held
  always_ff @(posedge clk) begin
    for (int word = 0; word < PC_WORDS_PER_CYCLE; word++) begin
      if (PC_WORD_COUNT_W'(word) < pack_egress_word_count) begin
        shadow[SHADOW_INDEX_W'(pushed_total+word)] <= pack_egress_words[word];
      end
    end
  end

  assign shadow_head = shadow[SHADOW_INDEX_W'(sent_total)];

  // Control known out of reset
  control_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        m_axis_tvalid,
        egress_frame_credit_return,
        egress_ctrl_empty,
        egress_ctrl_event_word_out,
        egress_ctrl_event_packet_out
      }
  ));

  payload_known :
  assert property (@(posedge clk) disable iff (checks_off) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ));

  input_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {pack_egress_word_count, pack_egress_release}
  ));

  // Packer keeps to its reservations
  release_sizes :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_release inside {2'd0, 2'(PC_RESERVE_BEAT), 2'(PC_RESERVE_TRAILER)});

  words_within_release :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_word_count <= pack_egress_release);

  // AXI4-Stream master rules
  tvalid_held :
  assert property (@(posedge clk) disable iff (checks_off)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  payload_stable :
  assert property (@(posedge clk) disable iff (checks_off) m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ));

  idle_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !m_axis_tvalid
      && !m_axis_tuser && !m_axis_tlast);

  // Words leave intact and in order
  words_in_order :
  assert property (@(posedge clk) disable iff (checks_off) axis_handshake |-> held != '0
      && m_axis_tdata == shadow_head.data
      && m_axis_tuser == shadow_head.first
      && m_axis_tlast == shadow_head.last);

  // FIFO and skid never overflow
  held_within_credits :
  assert property (@(posedge clk) disable iff (checks_off) held <= PC_CREDITS);

  skid_one_word :
  assert property (@(posedge clk) disable iff (checks_off) skid_count_next <= PENDING_W'(PC_OUT_SKID));

  ram_within_depth :
  assert property (@(posedge clk) disable iff (checks_off) ram_count <= RAM_COUNT_W'(PC_OUT_DEPTH));

  prefetch_within_depth :
  assert property (@(posedge clk) disable iff (checks_off)
      prefetch_count <= PREFETCH_COUNT_W'(PREFETCH_DEPTH));

  words_accounted :
  assert property (@(posedge clk) disable iff (checks_off)
      held == TOTAL_W'(skid_valid) + TOTAL_W'(ram_count) + TOTAL_W'(read_valid_s1)
      + TOTAL_W'(read_valid_s2) + TOTAL_W'(prefetch_count) + TOTAL_W'(m_axis_tvalid));

  empty_matches :
  assert property (@(posedge clk) disable iff (checks_off) egress_ctrl_empty == (held == '0));

  // Every release comes back once its words have left
  credits_conserved :
  assert property (@(posedge clk) disable iff (checks_off)
      returned_total + TOTAL_W'(egress_frame_credit_return) == released_total - held);

  // Events follow handshakes by one cycle
  word_out_per_handshake :
  assert property (@(posedge clk) disable iff (checks_off) egress_ctrl_event_word_out == $past(
      axis_handshake
  ));

  packet_out_per_last :
  assert property (@(posedge clk) disable iff (checks_off) egress_ctrl_event_packet_out == $past(
      axis_handshake && m_axis_tlast
  ));

  // Interesting cases
  three_words_cover :
  cover property (@(posedge clk) disable iff (checks_off) pack_egress_word_count == 2'd3);

  skid_after_three_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      pack_egress_word_count == 2'd3 && write_count == PENDING_W'(2) ##1 skid_valid);

  skid_held_cover :
  cover property (@(posedge clk) disable iff (checks_off) skid_valid ##1 skid_valid);

  banks_full_cover :
  cover property (@(posedge clk) disable iff (checks_off) ram_count == RAM_COUNT_W'(PC_OUT_DEPTH));

  credits_all_held_cover :
  cover property (@(posedge clk) disable iff (checks_off) held == PC_CREDITS);

  bypass_two_cover :
  cover property (@(posedge clk) disable iff (checks_off) bypass && write_count == PENDING_W'(2));

  bank_stream_cover :
  cover property (@(posedge clk) disable iff (checks_off) ram_read && read_valid_s1 && read_valid_s2);

  stall_with_last_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      m_axis_tvalid && m_axis_tlast && !m_axis_tready);

endmodule
