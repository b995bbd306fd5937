// Packer checker

module vhc_pc_pack_chk
  import vhc_pc_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   code_pack_valid,
    input pc_code_item_t                          code_pack_item,
    input logic                                   sample_in,
    input logic          [          PC_OUT_W-1:0] acc_bits,
    input logic          [  $clog2(PC_OUT_W)-1:0] acc_fill,
    input logic          [   PC_WORD_COUNT_W-1:0] pack_egress_word_count,
    input pc_out_word_t  [PC_WORDS_PER_CYCLE-1:0] pack_egress_words,
    input logic          [   PC_WORD_COUNT_W-1:0] pack_egress_release
);

  localparam int unsigned LATENCY = 3;
  localparam int unsigned SYNC_LSB = PC_OUT_W - $bits(PC_SYNC);
  localparam int unsigned VERSION_LSB = SYNC_LSB - $bits(PC_VERSION);

  localparam logic [PC_WORD_COUNT_W-1:0] RESERVE_BEAT = PC_WORD_COUNT_W'(PC_RESERVE_BEAT);
  localparam logic [PC_WORD_COUNT_W-1:0] RESERVE_TRAILER = PC_WORD_COUNT_W'(PC_RESERVE_TRAILER);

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

  logic     [           LATENCY-1:0] valid_history;
  pc_kind_e                          kind_history      [LATENCY];
  pc_kind_e                          kind_out;
  logic                              packet_open;
  logic                              payload_seen;
  logic                              packet_open_next;
  logic                              payload_seen_next;
  logic     [PC_WORDS_PER_CYCLE-1:0] word_misframed;
  logic     [PC_WORDS_PER_CYCLE-1:0] word_bad_header;

  // Delay the items by the latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[LATENCY-2:0], code_pack_valid};
    end
  end

  always_ff @(posedge clk) begin
    kind_history[0] <= code_pack_item.kind;
    for (int unsigned stage = 1; stage < LATENCY; stage++) begin
      kind_history[stage] <= kind_history[stage-1];
    end
  end

  assign kind_out = kind_history[LATENCY-1];

  // Walk the words of the cycle through the packet framing
  always_comb begin
    packet_open_next = packet_open;
    payload_seen_next = payload_seen;
    word_misframed = '0;
    word_bad_header = '0;
    for (int unsigned index = 0; index < PC_WORDS_PER_CYCLE; index++) begin
      if (PC_WORD_COUNT_W'(index) < pack_egress_word_count) begin
        if (pack_egress_words[index].first) begin
          word_misframed[index] = packet_open_next || pack_egress_words[index].last;
          word_bad_header[index] = pack_egress_words[index].data[PC_OUT_W-1:SYNC_LSB] != PC_SYNC
              || pack_egress_words[index].data[SYNC_LSB-1:VERSION_LSB] != PC_VERSION;
          packet_open_next = 1'b1;
          payload_seen_next = 1'b0;
        end else if (pack_egress_words[index].last) begin
          word_misframed[index] = !packet_open_next || !payload_seen_next;
          packet_open_next = 1'b0;
        end else begin
          word_misframed[index] = !packet_open_next;
          payload_seen_next = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open  <= 1'b0;
      payload_seen <= 1'b0;
    end else begin
      packet_open  <= packet_open_next;
      payload_seen <= payload_seen_next;
    end
  end

  // Items in
  in_valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(code_pack_valid));

  in_item_known :
  assert property (@(posedge clk) disable iff (checks_off) code_pack_valid |-> !$isunknown(
      code_pack_item
  ));

  in_length_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      code_pack_valid |-> code_pack_item.length <= PC_ITEM_LEN_W'(PC_ITEM_BITS));

  // Accumulator holds only its fill
  acc_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown({acc_bits, acc_fill}));

  acc_below_fill_zero :
  assert property (@(posedge clk) disable iff (checks_off) (acc_bits << acc_fill) == '0);

  // Fixed latency, in order, within the reservation
  out_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {pack_egress_word_count, pack_egress_release}
  ));

  words_known :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_word_count != '0 |-> !$isunknown(
      pack_egress_words[0]
  ));

  second_word_known :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_word_count >= PC_WORD_COUNT_W'(2) |-> !$isunknown(
      pack_egress_words[1]
  ));

  third_word_known :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_word_count == PC_WORD_COUNT_W'(3) |-> !$isunknown(
      pack_egress_words[2]
  ));

  release_allowed :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_release == '0 || pack_egress_release == RESERVE_BEAT
      || pack_egress_release == RESERVE_TRAILER);

  words_within_reservation :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_word_count <= pack_egress_release);

  release_delayed :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_release == (!valid_history[LATENCY-1] ? '0 :
      kind_out == PC_KIND_TRAILER ? RESERVE_TRAILER : RESERVE_BEAT));

  header_one_word :
  assert property (@(posedge clk) disable iff (checks_off)
      valid_history[LATENCY-1] && kind_out == PC_KIND_HEADER |->
      pack_egress_word_count == PC_WORD_COUNT_W'(1) && pack_egress_words[0].first);

  trailer_closes :
  assert property (@(posedge clk) disable iff (checks_off)
      valid_history[LATENCY-1] && kind_out == PC_KIND_TRAILER |->
      pack_egress_word_count >= PC_WORD_COUNT_W'(2)
      && pack_egress_words[pack_egress_word_count-1'b1].last);

  sample_at_most_one_word :
  assert property (@(posedge clk) disable iff (checks_off)
      valid_history[LATENCY-1] && kind_out == PC_KIND_SAMPLE |->
      pack_egress_word_count <= PC_WORD_COUNT_W'(1));

  // Packets framed by a header word and a final word
  words_framed :
  assert property (@(posedge clk) disable iff (checks_off) word_misframed == '0);

  header_word_fields :
  assert property (@(posedge clk) disable iff (checks_off) word_bad_header == '0);

  // Interesting cycles
  three_words :
  cover property (@(posedge clk) disable iff (checks_off)
      pack_egress_word_count == PC_WORD_COUNT_W'(3));

  trailer_two_words :
  cover property (@(posedge clk) disable iff (checks_off)
      pack_egress_word_count == PC_WORD_COUNT_W'(2));

  sample_fills_word_exactly :
  cover property (@(posedge clk) disable iff (checks_off)
      sample_in && PC_ITEM_LEN_W'(acc_fill) + code_pack_item.length == PC_ITEM_LEN_W'(PC_OUT_W));

  packets_back_to_back :
  cover property (@(posedge clk) disable iff (checks_off)
      pack_egress_word_count != '0 && pack_egress_words[0].first && packet_open == 1'b0
      && $past(
      pack_egress_word_count != '0
  ));

endmodule
