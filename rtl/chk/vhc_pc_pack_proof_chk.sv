// Bit packing proof checker

module vhc_pc_pack_proof_chk
  import vhc_pc_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   code_pack_valid,
    input pc_code_item_t                          code_pack_item,
    input logic          [   PC_WORD_COUNT_W-1:0] pack_egress_word_count,
    input pc_out_word_t  [PC_WORDS_PER_CYCLE-1:0] pack_egress_words,
    input logic          [   PC_WORD_COUNT_W-1:0] pack_egress_release
);

  localparam int unsigned LATENCY = 3;
  localparam int unsigned FILL_W = $clog2(PC_OUT_W);
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned AGE_W = 2;

  typedef struct packed {
    logic                       valid;
    pc_kind_e                   kind;
    logic [PC_WORD_COUNT_W-1:0] count;
    logic [PC_IN_W-1:0]         word;
    logic [PC_ROW_LEN_W-1:0]    row_len;
  } expect_t;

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

  logic                             header_in;
  logic                             sample_in;
  logic                             trailer_in;
  logic                             packet_open;
  logic    [            FILL_W-1:0] fill;
  logic    [     PC_ITEM_LEN_W-1:0] fill_total;
  logic    [     PC_ITEM_LEN_W-1:0] pad_len;
  logic    [   PC_WORD_COUNT_W-1:0] payload_words;
  logic    [      PC_ITEM_BITS-1:0] length_mask;
  expect_t                          expect_in;
  expect_t                          expect_line   [LATENCY];
  expect_t                          expect_out;
  logic    [PC_WORDS_PER_CYCLE-1:0] slot_first;
  logic    [PC_WORDS_PER_CYCLE-1:0] slot_last;
  logic    [PC_WORDS_PER_CYCLE-1:0] slot_used;

  assign header_in = code_pack_valid && code_pack_item.kind == PC_KIND_HEADER;
  assign sample_in = code_pack_valid && code_pack_item.kind == PC_KIND_SAMPLE;
  assign trailer_in = code_pack_valid && code_pack_item.kind == PC_KIND_TRAILER;

  // Follow the open packet and the bits not yet in a whole word
  assign fill_total = PC_ITEM_LEN_W'(fill) + code_pack_item.length;
  assign pad_len = PC_ITEM_LEN_W'(FILL_W'(PC_OUT_W - fill_total[FILL_W-1:0]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
      fill        <= '0;
    end else begin
      if (header_in || trailer_in) begin
        packet_open <= header_in;
        fill        <= '0;
      end else if (sample_in) begin
        fill <= fill_total[FILL_W-1:0];
      end
    end
  end

  // Expect the words of each item after the latency
  always_comb begin
    payload_words = '0;
    if (sample_in) begin
      payload_words = PC_WORD_COUNT_W'(fill_total >= PC_ITEM_LEN_W'(PC_OUT_W));
    end else if (trailer_in) begin
      payload_words = (fill_total > PC_ITEM_LEN_W'(PC_OUT_W)) ? 2'd2 : 2'd1;
    end
    expect_in = '{
        valid: code_pack_valid,
        kind: code_pack_item.kind,
        count: header_in ? 2'd1 : trailer_in ? payload_words + 2'd1 : payload_words,
        word: code_pack_item.word,
        row_len: code_pack_item.row_len
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        expect_line[stage] <= '0;
      end
    end else begin
      expect_line[0] <= expect_in;
      for (int stage = 1; stage < LATENCY; stage++) begin
        expect_line[stage] <= expect_line[stage-1];
      end
    end
  end

  assign expect_out = expect_line[LATENCY-1];

  always_comb begin
    for (int slot = 0; slot < PC_WORDS_PER_CYCLE; slot++) begin
      slot_used[slot]  = PC_WORD_COUNT_W'(slot) < pack_egress_word_count;
      slot_first[slot] = pack_egress_words[slot].first;
      slot_last[slot]  = pack_egress_words[slot].last;
    end
  end

  // Items fit the packer, in packet order
  assign length_mask = (code_pack_item.length >= PC_ITEM_LEN_W'(PC_ITEM_BITS)) ? '0
      : ({PC_ITEM_BITS{1'b1}} >> code_pack_item.length);

  item_fits :
  assert property (@(posedge clk) disable iff (checks_off)
      sample_in || trailer_in |-> code_pack_item.length <= PC_ITEM_LEN_W'(PC_ITEM_BITS)
      && (code_pack_item.bits & length_mask) == '0);

  end_length :
  assert property (@(posedge clk) disable iff (checks_off)
      trailer_in |-> code_pack_item.length == PC_ITEM_LEN_W'(PC_END_LEN));

  packet_order :
  assert property (@(posedge clk) disable iff (checks_off)
      code_pack_valid |-> (code_pack_item.kind == PC_KIND_HEADER) == !packet_open);

  // Words, flags and reservations leave as expected
  word_count_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_word_count == (expect_out.valid ? expect_out.count : '0));

  release_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      pack_egress_release == (!expect_out.valid ? '0
      : (expect_out.kind == PC_KIND_TRAILER) ? 2'(PC_RESERVE_TRAILER) : 2'(PC_RESERVE_BEAT)));

  first_flags :
  assert property (@(posedge clk) disable iff (checks_off)
      (slot_first & slot_used) == ((expect_out.valid && expect_out.kind == PC_KIND_HEADER) ? 3'b001 : 3'b000));

  last_flags :
  assert property (@(posedge clk) disable iff (checks_off)
      (slot_last & slot_used) == ((expect_out.valid && expect_out.kind == PC_KIND_TRAILER) ?
      (slot_used ^ (slot_used >> 1)) : 3'b000));

  header_word :
  assert property (@(posedge clk) disable iff (checks_off)
      expect_out.valid && expect_out.kind == PC_KIND_HEADER |-> pack_egress_words[0].data
      == {PC_SYNC, PC_VERSION, expect_out.row_len, expect_out.word});

  trailer_field :
  assert property (@(posedge clk) disable iff (checks_off)
      expect_out.valid && expect_out.kind == PC_KIND_TRAILER
      |-> pack_egress_words[pack_egress_word_count-1'b1].data[PC_OUT_W-1-:PC_IN_W]
      == expect_out.word);

  // Watch one bit at a time, or a padding bit after END, at a rotating offset
  logic         [PC_ITEM_LEN_W-1:0] watch_offset;
  logic                             watch_in_item;
  logic         [PC_ITEM_LEN_W-1:0] watch_position;
  logic                             watch_start;
  logic                             watching;
  logic                             watched_value;
  logic         [       FILL_W-1:0] watched_bit;
  logic                             watched_held;
  logic         [        AGE_W-1:0] watched_age;
  logic         [       SLOT_W-1:0] watched_slot;
  logic                             watched_out;
  pc_out_word_t                     watched_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_offset <= '0;
    end else begin
      watch_offset <= watch_offset + PC_ITEM_LEN_W'(37);
    end
  end

  assign watch_in_item = watch_offset < code_pack_item.length;
  assign watch_position = PC_ITEM_LEN_W'(fill) + watch_offset;
  assign watch_start = !watching && ((sample_in && watch_in_item)
      || (trailer_in && (watch_offset < code_pack_item.length + pad_len)));

  // A held bit leaves with the next item that completes a word, as its first word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching     <= 1'b0;
      watched_held <= 1'b0;
      watched_age  <= '0;
    end else if (watch_start) begin
      watching     <= 1'b1;
      watched_held <= (watch_position >> FILL_W) >= PC_ITEM_LEN_W'(payload_words);
      watched_age  <= AGE_W'(1);
    end else if (watching && watched_held) begin
      if (payload_words != '0) begin
        watched_held <= 1'b0;
        watched_age  <= AGE_W'(1);
      end
    end else if (watching) begin
      if (watched_age == AGE_W'(LATENCY)) begin
        watching <= 1'b0;
      end else begin
        watched_age <= watched_age + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watched_value <= watch_in_item && code_pack_item.bits[~watch_offset[FILL_W-1:0]];
      watched_bit   <= ~watch_position[FILL_W-1:0];
      watched_slot  <= SLOT_W'(watch_position >> FILL_W);
    end else if (watching && watched_held && payload_words != '0) begin
      watched_slot <= '0;
    end
  end

  assign watched_out  = watching && !watched_held && (watched_age == AGE_W'(LATENCY));
  assign watched_word = pack_egress_words[watched_slot];

  // Watched bit leaves once, in its word and place
  watched_word_sent :
  assert property (@(posedge clk) disable iff (checks_off)
      watched_out |-> watched_slot < pack_egress_word_count && !watched_word.first
      && !watched_word.last);

  watched_bit_placed :
  assert property (@(posedge clk) disable iff (checks_off)
      watched_out |-> watched_word.data[watched_bit] == watched_value);

  held_bit_in_open_packet :
  assert property (@(posedge clk) disable iff (checks_off) watching && watched_held |-> packet_open && fill != '0);

endmodule
