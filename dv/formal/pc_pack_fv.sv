// Compressor bit packing proof

module pc_pack_fv
  import vhc_pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free items from the selector
    input logic         select_valid,
    input pc_sel_item_t select_item,

    // Choice of the watched bit: an offset into the next item's bits or its padding
    input logic                     watch_pick,
    input logic [PC_ITEM_LEN_W-1:0] watch_offset
);

  localparam int unsigned PACK_LATENCY = 3;
  localparam int unsigned CODE_LATENCY = 3;
  localparam int unsigned FILL_W = $clog2(PC_OUT_W);
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned AGE_W = 3;

  typedef struct packed {
    logic                       valid;
    pc_kind_e                   kind;
    logic [PC_WORD_COUNT_W-1:0] count;
    logic [PC_IN_W-1:0]         word;
    logic [PC_ROW_LEN_W-1:0]    row_len;
  } expect_t;

  logic                                   code_valid;
  pc_code_item_t                          code_item;
  logic          [   PC_WORD_COUNT_W-1:0] word_count;
  pc_out_word_t  [PC_WORDS_PER_CYCLE-1:0] words;
  logic          [   PC_WORD_COUNT_W-1:0] release_count;

  logic                                   reset_done = 1'b0;
  logic                                   packet_open;
  logic          [      CODE_LATENCY-1:0] select_valid_line;
  pc_kind_e                               select_kind_line  [CODE_LATENCY];
  logic          [      CODE_LATENCY-1:0] packet_open_line;
  logic                                   pack_open;
  logic                                   header_in;
  logic                                   sample_in;
  logic                                   trailer_in;
  logic          [            FILL_W-1:0] fill;
  logic          [     PC_ITEM_LEN_W-1:0] fill_total;
  logic          [     PC_ITEM_LEN_W-1:0] pad_len;
  logic          [   PC_WORD_COUNT_W-1:0] payload_words;
  expect_t                                expect_in;
  expect_t                                expect_line       [PACK_LATENCY];
  expect_t                                expect_out;
  logic          [      PC_ITEM_BITS-1:0] length_mask;

  vhc_pc_code u_code (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .select_code_valid         (select_valid),
      .select_code_item          (select_item),
      .code_pack_valid           (code_valid),
      .code_pack_item            (code_item),
      .code_ctrl_event_escape    (),
      .code_ctrl_event_block_zero(),
      .code_ctrl_event_block_raw (),
      .code_ctrl_event_block_rice()
  );

  vhc_pc_pack u_pack (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .code_pack_valid       (code_valid),
      .code_pack_item        (code_item),
      .pack_egress_word_count(word_count),
      .pack_egress_words     (words),
      .pack_egress_release   (release_count)
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end

  // Keep items in packet order: a header, any samples, a trailer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
    end else if (select_valid && select_item.kind != PC_KIND_SAMPLE) begin
      packet_open <= select_item.kind == PC_KIND_HEADER;
    end
  end

  always_comb begin
    if (select_valid) begin
      assume (select_item.kind inside {PC_KIND_HEADER, PC_KIND_SAMPLE, PC_KIND_TRAILER});
      assume ((select_item.kind == PC_KIND_HEADER) == !packet_open);
    end
  end

  // Coder passes every item with a fixed latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid_line <= '0;
      packet_open_line  <= '0;
    end else begin
      select_valid_line <= {select_valid_line[CODE_LATENCY-2:0], select_valid};
      packet_open_line  <= {packet_open_line[CODE_LATENCY-2:0], packet_open};
    end
    select_kind_line[0] <= select_item.kind;
    for (int stage = 1; stage < CODE_LATENCY; stage++) begin
      select_kind_line[stage] <= select_kind_line[stage-1];
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (code_valid == select_valid_line[CODE_LATENCY-1]);
      assert (u_code.valid_s1 == select_valid_line[0]);
      assert (u_code.valid_s2 == select_valid_line[1]);
      assert (!u_code.valid_s1 || (u_code.kind_s1 == select_kind_line[0]));
      assert (!u_code.valid_s2 || (u_code.kind_s2 == select_kind_line[1]));
      assert (!code_valid || (code_item.kind == select_kind_line[2]));
      assert (!code_valid || ((code_item.kind == PC_KIND_HEADER) == !pack_open));
    end
  end

  // Follow the open packet as the packer sees it
  assign pack_open = packet_open_line[CODE_LATENCY-1];

  // Coder items fit the packer: at most 64 bits, nothing below the length
  assign length_mask = (code_item.length >= PC_ITEM_LEN_W'(PC_ITEM_BITS)) ? '0
      : ({PC_ITEM_BITS{1'b1}} >> code_item.length);

  always_comb begin
    if (rst_n && code_valid) begin
      assert (code_item.length <= PC_ITEM_LEN_W'(PC_ITEM_BITS));
      assert ((code_item.bits & length_mask) == '0);
      if (code_item.kind == PC_KIND_TRAILER) begin
        assert (code_item.length == PC_ITEM_LEN_W'(PC_END_LEN));
      end
    end
  end

  // Count the bits of the open packet that are not yet in a whole word
  assign header_in = code_valid && code_item.kind == PC_KIND_HEADER;
  assign sample_in = code_valid && code_item.kind == PC_KIND_SAMPLE;
  assign trailer_in = code_valid && code_item.kind == PC_KIND_TRAILER;
  assign fill_total = PC_ITEM_LEN_W'(fill) + code_item.length;
  assign pad_len = PC_ITEM_LEN_W'(FILL_W'(PC_OUT_W - fill_total[FILL_W-1:0]));

  always_ff @(posedge clk) begin
    if (!rst_n || header_in || trailer_in) begin
      fill <= '0;
    end else if (sample_in) begin
      fill <= fill_total[FILL_W-1:0];
    end
  end

  // Expect the words of each item three cycles later
  // A sample completes a word when the bits reach 64, and a trailer flushes every bit held
  // in whole words padded with zeros, then adds the final word.
  always_comb begin
    payload_words = '0;
    if (sample_in) begin
      payload_words = PC_WORD_COUNT_W'(fill_total >= PC_ITEM_LEN_W'(PC_OUT_W));
    end else if (trailer_in) begin
      payload_words = (fill_total > PC_ITEM_LEN_W'(PC_OUT_W)) ? 2'd2 : 2'd1;
    end
    expect_in = '{
        valid: code_valid,
        kind: code_item.kind,
        count: header_in ? 2'd1 : trailer_in ? payload_words + 2'd1 : payload_words,
        word: code_item.word,
        row_len: code_item.row_len
    };
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < PACK_LATENCY; stage++) begin
        expect_line[stage].valid <= 1'b0;
      end
    end else begin
      expect_line[0] <= expect_in;
      for (int stage = 1; stage < PACK_LATENCY; stage++) begin
        expect_line[stage] <= expect_line[stage-1];
      end
    end
  end

  assign expect_out = expect_line[PACK_LATENCY-1];

  // Words, flags and reservations leave as expected
  always_comb begin
    if (rst_n) begin
      if (!expect_out.valid) begin
        assert (word_count == '0);
        assert (release_count == '0);
      end else begin
        assert (word_count == expect_out.count);
        assert (release_count == ((expect_out.kind == PC_KIND_TRAILER) ? 2'(PC_RESERVE_TRAILER)
            : 2'(PC_RESERVE_BEAT)));
      end
      for (int slot = 0; slot < PC_WORDS_PER_CYCLE; slot++) begin
        if (PC_WORD_COUNT_W'(slot) < word_count) begin
          assert (words[slot].first == (expect_out.kind == PC_KIND_HEADER));
          assert (words[slot].last
              == ((expect_out.kind == PC_KIND_TRAILER) && (PC_WORD_COUNT_W'(slot + 1) == word_count)));
        end
      end
      if (expect_out.valid && expect_out.kind == PC_KIND_HEADER) begin
        assert (words[0].data == {PC_SYNC, PC_VERSION, expect_out.row_len, expect_out.word});
      end
      if (expect_out.valid && expect_out.kind == PC_KIND_TRAILER) begin
        assert (words[word_count-1].data[PC_OUT_W-1:PC_OUT_W-PC_IN_W] == expect_out.word);
      end
    end
  end

  // Watch one bit of the stream, or of the padding after END
  logic                     watch_start;
  logic                     watch_in_item;
  logic [PC_ITEM_LEN_W-1:0] watch_position;
  logic                     watching;
  logic                     watched_left;
  logic                     watched_value;
  logic [       FILL_W-1:0] watched_bit;
  logic                     watched_held;
  logic [        AGE_W-1:0] watched_age;
  logic [       SLOT_W-1:0] watched_slot;
  logic                     watched_out;
  logic [     PC_OUT_W-1:0] watched_word;

  assign watch_in_item = watch_offset < code_item.length;
  assign watch_position = PC_ITEM_LEN_W'(fill) + watch_offset;
  assign watch_start = !watching && !watched_left && watch_pick
      && ((sample_in && watch_in_item) || (trailer_in && (watch_offset < code_item.length + pad_len)));

  // A held bit leaves with the next item that completes a word, as its first word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching     <= 1'b0;
      watched_left <= 1'b0;
      watched_held <= 1'b0;
      watched_age  <= '0;
      watched_slot <= '0;
    end else if (watch_start) begin
      watching      <= 1'b1;
      watched_value <= watch_in_item && code_item.bits[PC_ITEM_BITS-1-watch_offset];
      watched_bit   <= ~watch_position[FILL_W-1:0];
      watched_slot  <= SLOT_W'(watch_position >> FILL_W);
      watched_held  <= (watch_position >> FILL_W) >= PC_ITEM_LEN_W'(payload_words);
      watched_age   <= AGE_W'(1);
    end else if (watching && watched_held) begin
      if (payload_words != '0) begin
        watched_held <= 1'b0;
        watched_slot <= '0;
        watched_age  <= AGE_W'(1);
      end
    end else if (watching) begin
      if (watched_age == AGE_W'(PACK_LATENCY)) begin
        watching     <= 1'b0;
        watched_left <= 1'b1;
      end else begin
        watched_age <= watched_age + 1'b1;
      end
    end
  end

  assign watched_out  = watching && !watched_held && (watched_age == AGE_W'(PACK_LATENCY));
  assign watched_word = words[watched_slot].data;

  // Watched bit leaves once, in its word and place
  always_comb begin
    if (rst_n && watched_out) begin
      assert (PC_WORD_COUNT_W'(watched_slot) < word_count);
      assert (!words[watched_slot].first && !words[watched_slot].last);
      assert (watched_word[watched_bit] == watched_value);
    end
  end

  // Locate the watched bit and the held bits, which close the induction
  logic [PC_OUT_W-1:0] stage_word;

  always_comb begin
    case (watched_age)
      AGE_W'(1): stage_word = (watched_slot == '0) ? u_pack.data_a_s1 : u_pack.data_b_s1;
      AGE_W'(2): stage_word = (watched_slot == '0) ? u_pack.data_a_s2 : u_pack.data_b_s2;
      default:   stage_word = watched_word;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      assert (u_pack.acc_fill == fill);
      assert ((u_pack.acc_bits & ({PC_OUT_W{1'b1}} >> fill)) == '0);
      assert (pack_open || (fill == '0));
      assert (u_pack.valid_s1 == expect_line[0].valid);
      assert (u_pack.valid_s2 == expect_line[1].valid);
      for (int stage = 0; stage < PACK_LATENCY - 1; stage++) begin
        if (expect_line[stage].valid) begin
          assert (expect_line[stage].kind inside {PC_KIND_HEADER, PC_KIND_SAMPLE, PC_KIND_TRAILER});
        end
      end
      if (expect_line[0].valid) begin
        assert (u_pack.header_s1 == (expect_line[0].kind == PC_KIND_HEADER));
        assert (u_pack.trailer_s1 == (expect_line[0].kind == PC_KIND_TRAILER));
        assert (u_pack.word_count_s1 == expect_line[0].count);
      end
      if (expect_line[1].valid) begin
        assert (u_pack.header_s2 == (expect_line[1].kind == PC_KIND_HEADER));
        assert (u_pack.word_count_s2 == expect_line[1].count);
        assert (u_pack.word_b_s2 == (expect_line[1].kind == PC_KIND_TRAILER
            && expect_line[1].count == 2'd3));
      end
    end

    if (rst_n && watching && watched_held) begin
      assert (u_pack.acc_bits[watched_bit] == watched_value);
      assert (fill != '0);
      assert (pack_open);
      assert (watched_bit >= ~fill + 1'b1);
    end

    if (rst_n && watching && !watched_held) begin
      assert (watched_slot <= SLOT_W'(1));
      assert (expect_line[watched_age-1].valid);
      assert (expect_line[watched_age-1].kind != PC_KIND_HEADER);
      assert (SLOT_W'(expect_line[watched_age-1].count)
          > watched_slot + SLOT_W'(expect_line[watched_age-1].kind == PC_KIND_TRAILER));
      assert (stage_word[watched_bit] == watched_value);
    end
  end

endmodule
