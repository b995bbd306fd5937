// Output FIFO proof checker

module vhc_pc_egress_proof_chk
  import vhc_pc_pkg::*;
#(
    parameter int unsigned RAM_COUNT_W      = 8,
    parameter int unsigned PREFETCH_COUNT_W = 3,
    parameter int unsigned PENDING_W        = 3,
    parameter int unsigned BANK_ADDR_W      = 6
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic         [   PC_WORD_COUNT_W-1:0]                  pack_egress_word_count,
    input pc_out_word_t [PC_WORDS_PER_CYCLE-1:0]                  pack_egress_words,
    input logic         [   PC_WORD_COUNT_W-1:0]                  pack_egress_release,
    input logic                                                   m_axis_tvalid,
    input logic                                                   m_axis_tready,
    input logic         [          PC_OUT_W-1:0]                  m_axis_tdata,
    input logic                                                   m_axis_tuser,
    input logic                                                   m_axis_tlast,
    input logic                                                   skid_valid,
    input logic         [         PENDING_W-1:0]                  skid_count_next,
    input logic         [       RAM_COUNT_W-1:0]                  ram_count,
    input logic                                                   read_valid_s1,
    input logic                                                   read_valid_s2,
    input logic         [  PREFETCH_COUNT_W-1:0]                  prefetch_count,
    input logic         [  PREFETCH_COUNT_W-1:0]                  prefetch_reserved,
    input logic         [       BANK_ADDR_W-1:0]                  ram_read_row,
    input logic         [                   1:0]                  bank_re,
    input logic         [                   1:0]                  bank_we,
    input logic         [                   1:0][BANK_ADDR_W-1:0] bank_waddr
);

  localparam int unsigned TOTAL_W = 32;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned SLOT_W = 2;

  // A skid word is left only by a trailer's words, or by a nearly full bank pair
  localparam int unsigned SKID_RAM_LEVEL = PC_OUT_DEPTH - 2;

  localparam logic [PC_WORD_COUNT_W-1:0] RELEASE_BEAT = PC_WORD_COUNT_W'(PC_RESERVE_BEAT);
  localparam logic [PC_WORD_COUNT_W-1:0] RELEASE_TRAILER = PC_WORD_COUNT_W'(PC_RESERVE_TRAILER);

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

  logic                       handshake;
  logic         [TOTAL_W-1:0] pushed_total;
  logic         [TOTAL_W-1:0] sent_total;
  logic         [TOTAL_W-1:0] held;
  logic         [TOTAL_W-1:0] stored;
  logic                       trailer_before;
  logic                       packet_open;
  logic                       header_words;
  logic                       sample_words;
  logic                       trailer_words;
  logic         [ SLOT_W-1:0] pick_slot;
  logic                       tracking;
  logic                       track_start;
  logic                       tracked_send;
  logic         [TOTAL_W-1:0] tracked_sequence;
  pc_out_word_t               tracked_word;
  logic                       last_word_last;

  assign handshake = m_axis_tvalid && m_axis_tready;
  assign held = pushed_total - sent_total;
  assign stored = TOTAL_W'(skid_valid) + TOTAL_W'(ram_count) + TOTAL_W'(read_valid_s1)
      + TOTAL_W'(read_valid_s2) + TOTAL_W'(prefetch_count) + TOTAL_W'(m_axis_tvalid);

  // Count words in and out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_total <= '0;
      sent_total   <= '0;
    end else begin
      pushed_total <= pushed_total + TOTAL_W'(pack_egress_word_count);
      sent_total   <= sent_total + TOTAL_W'(handshake);
    end
  end

  // Classify the packer's words as the proof's packer does
  assign last_word_last = pack_egress_words[pack_egress_word_count-1'b1].last;
  assign header_words = pack_egress_release == RELEASE_BEAT && pack_egress_word_count == 2'd1
      && pack_egress_words[0].first;
  assign sample_words = pack_egress_release == RELEASE_BEAT && !header_words;
  assign trailer_words = pack_egress_release == RELEASE_TRAILER;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open    <= 1'b0;
      trailer_before <= 1'b0;
    end else begin
      trailer_before <= trailer_words;
      if (header_words || trailer_words) begin
        packet_open <= header_words;
      end
    end
  end

  // Follow one word at a time, taken from each slot in turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_slot <= '0;
    end else if (pack_egress_word_count != '0) begin
      pick_slot <= (pick_slot == SLOT_W'(PC_WORDS_PER_CYCLE - 1)) ? '0 : pick_slot + 1'b1;
    end
  end

  assign track_start  = !tracking && (pick_slot < pack_egress_word_count);
  assign tracked_send = tracking && handshake && (sent_total == tracked_sequence);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else if (tracked_send) begin
      tracking <= 1'b0;
    end else if (track_start) begin
      tracking <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      tracked_sequence <= pushed_total + TOTAL_W'(pick_slot);
      tracked_word     <= pack_egress_words[pick_slot];
    end
  end

  // Packer keeps to its reservations and its word patterns
  release_sizes :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_release inside {2'd0, RELEASE_BEAT, RELEASE_TRAILER});

  words_within_release :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_word_count <= pack_egress_release);

  header_in_closed_packet :
  assert property (@(posedge clk) disable iff (checks_off) header_words |-> !packet_open);

  sample_in_open_packet :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_words |-> packet_open && (pack_egress_word_count == '0
      || (!pack_egress_words[0].first && !pack_egress_words[0].last)));

  trailer_in_open_packet :
  assert property (@(posedge clk) disable iff (checks_off)
      trailer_words |-> packet_open && pack_egress_word_count >= 2'd2 && last_word_last
      && !pack_egress_words[0].first && !pack_egress_words[0].last);

  // Output buffer and skid never overflow
  words_accounted :
  assert property (@(posedge clk) disable iff (checks_off) held == stored);

  held_within_credits :
  assert property (@(posedge clk) disable iff (checks_off) held <= PC_CREDITS);

  skid_one_word :
  assert property (@(posedge clk) disable iff (checks_off) skid_count_next <= PENDING_W'(PC_OUT_SKID));

  banks_within_depth :
  assert property (@(posedge clk) disable iff (checks_off) ram_count <= RAM_COUNT_W'(PC_OUT_DEPTH));

  prefetch_within_depth :
  assert property (@(posedge clk) disable iff (checks_off)
      prefetch_reserved <= PREFETCH_COUNT_W'(PREFETCH_DEPTH));

  skid_after_trailer :
  assert property (@(posedge clk) disable iff (checks_off)
      skid_valid |-> trailer_before || ram_count >= RAM_COUNT_W'(SKID_RAM_LEVEL));

  // Banks never read and write one address in a cycle
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    bank_no_collision :
    assert property (@(posedge clk) disable iff (checks_off)
        bank_re[bank] && bank_we[bank] |-> bank_waddr[bank] != ram_read_row);
  end

  // Tracked word leaves intact, after every word ahead of it
  tracked_word_intact :
  assert property (@(posedge clk) disable iff (checks_off)
      tracked_send |-> m_axis_tdata == tracked_word.data && m_axis_tuser == tracked_word.first
      && m_axis_tlast == tracked_word.last);

  tracked_word_held :
  assert property (@(posedge clk) disable iff (checks_off)
      tracking |-> tracked_sequence - sent_total < held);

endmodule
