// Bit packer and packet words

module vhc_pc_pack
  import vhc_pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          code_pack_valid,
    input pc_code_item_t code_pack_item,

    output logic         [   PC_WORD_COUNT_W-1:0] pack_egress_word_count,
    output pc_out_word_t [PC_WORDS_PER_CYCLE-1:0] pack_egress_words,
    output logic         [   PC_WORD_COUNT_W-1:0] pack_egress_release
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned HALF_W = PC_OUT_W / 2;
  localparam int unsigned WINDOW_W = 2 * PC_OUT_W;
  localparam int unsigned FILL_W = $clog2(PC_OUT_W);
  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  localparam logic [PC_WORD_COUNT_W-1:0] RESERVE_BEAT = PC_WORD_COUNT_W'(PC_RESERVE_BEAT);
  localparam logic [PC_WORD_COUNT_W-1:0] RESERVE_TRAILER = PC_WORD_COUNT_W'(PC_RESERVE_TRAILER);
  localparam logic [PC_WORD_COUNT_W-1:0] ONE_WORD = PC_WORD_COUNT_W'(1);
  localparam logic [PC_WORD_COUNT_W-1:0] TWO_WORDS = PC_WORD_COUNT_W'(2);
  localparam logic [PC_WORD_COUNT_W-1:0] THREE_WORDS = PC_WORD_COUNT_W'(3);

  // Stage s1: accumulator
  logic                                    header_in;
  logic                                    sample_in;
  logic                                    trailer_in;
  pc_packet_header_t                       packet_header_in;
  logic              [       WINDOW_W-1:0] window_in;
  logic              [  PC_ITEM_LEN_W-1:0] fill_total_in;
  logic                                    word_full_in;
  logic                                    word_spill_in;
  logic              [       PC_OUT_W-1:0] acc_bits;
  logic              [         FILL_W-1:0] acc_fill;

  logic                                    valid_s1;
  logic                                    header_s1;
  logic                                    trailer_s1;
  logic                                    word_a_s1;
  logic                                    word_b_s1;
  logic              [PC_WORD_COUNT_W-1:0] word_count_s1;
  logic              [PC_WORD_COUNT_W-1:0] release_s1;
  logic              [       PC_OUT_W-1:0] data_a_s1;
  logic              [       PC_OUT_W-1:0] data_b_s1;
  logic              [        PC_IN_W-1:0] trailer_word_s1;

  // Stage s2: CRC over the first word
  logic              [          CRC_W-1:0] crc_base_s1;
  logic              [          CRC_W-1:0] crc_low_a_s1;
  logic              [          CRC_W-1:0] crc_a_s1;
  logic              [          CRC_W-1:0] crc_running;

  logic                                    valid_s2;
  logic                                    header_s2;
  logic                                    word_b_s2;
  logic              [PC_WORD_COUNT_W-1:0] word_count_s2;
  logic              [PC_WORD_COUNT_W-1:0] release_s2;
  logic              [       PC_OUT_W-1:0] data_a_s2;
  logic              [       PC_OUT_W-1:0] data_b_s2;
  logic              [        PC_IN_W-1:0] trailer_word_s2;
  logic              [          CRC_W-1:0] crc_s2;

  // Stage s3: final word, closing the CRC over the second payload word and the trailer word
  logic              [          CRC_W-1:0] crc_low_b_s2;
  logic              [          CRC_W-1:0] crc_high_b_s2;
  logic              [          CRC_W-1:0] crc_b_s2;
  logic              [          CRC_W-1:0] crc_trailer_s2;
  pc_packet_final_t                        final_s2;
  pc_out_word_t                            final_word_s2;
  pc_out_word_t                            payload_word_s2;
  pc_out_word_t                            second_word_s2;

  // Decode the incoming item
  assign header_in = code_pack_valid && code_pack_item.kind == PC_KIND_HEADER;
  assign sample_in = code_pack_valid && code_pack_item.kind == PC_KIND_SAMPLE;
  assign trailer_in = code_pack_valid && code_pack_item.kind == PC_KIND_TRAILER;

  assign packet_header_in = '{
          sync: PC_SYNC,
          version: PC_VERSION,
          row_len: code_pack_item.row_len,
          header: code_pack_item.word
      };

  // Append the item behind the bits already held
  // The bits below the fill level of the accumulator and below the length of an item are
  // zero, so an OR joins them and the padding after END comes for free.
  assign window_in = {acc_bits, PC_OUT_W'(0)} | ({code_pack_item.bits, PC_OUT_W'(0)} >> acc_fill);
  assign fill_total_in = PC_ITEM_LEN_W'(acc_fill) + code_pack_item.length;
  assign word_full_in = fill_total_in[FILL_W];
  assign word_spill_in = word_full_in && (fill_total_in[FILL_W-1:0] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_bits <= '0;
      acc_fill <= '0;
    end else if (header_in || trailer_in) begin
      acc_bits <= '0;
      acc_fill <= '0;
    end else if (sample_in) begin
      acc_bits <= word_full_in ? window_in[PC_OUT_W-1:0] : window_in[WINDOW_W-1:PC_OUT_W];
      acc_fill <= fill_total_in[FILL_W-1:0];
    end
  end

  // Count the words that the item completes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1      <= 1'b0;
      header_s1     <= 1'b0;
      trailer_s1    <= 1'b0;
      word_a_s1     <= 1'b0;
      word_b_s1     <= 1'b0;
      word_count_s1 <= '0;
      release_s1    <= '0;
    end else begin
      valid_s1   <= code_pack_valid;
      header_s1  <= header_in;
      trailer_s1 <= trailer_in;
      word_a_s1  <= header_in || trailer_in || (sample_in && word_full_in);
      word_b_s1  <= trailer_in && word_spill_in;
      if (header_in) begin
        word_count_s1 <= ONE_WORD;
        release_s1    <= RESERVE_BEAT;
      end else if (trailer_in) begin
        word_count_s1 <= word_spill_in ? THREE_WORDS : TWO_WORDS;
        release_s1    <= RESERVE_TRAILER;
      end else if (sample_in) begin
        word_count_s1 <= word_full_in ? ONE_WORD : '0;
        release_s1    <= RESERVE_BEAT;
      end else begin
        word_count_s1 <= '0;
        release_s1    <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (code_pack_valid) begin
      data_a_s1       <= header_in ? packet_header_in : window_in[WINDOW_W-1:PC_OUT_W];
      data_b_s1       <= window_in[PC_OUT_W-1:0];
      trailer_word_s1 <= code_pack_item.word;
    end
  end

  // Step the CRC over the first word, low half first
  // A header word restarts the CRC, so the running value is carried only from one payload
  // word to the next and two steps stay in the loop.
  assign crc_base_s1 = header_s1 ? CRC_INIT : crc_running;

  vhc_crc32 u_crc_low_a (
      .crc_in   (crc_base_s1),
      .beat_data(data_a_s1[HALF_W-1:0]),
      .crc_out  (crc_low_a_s1)
  );

  vhc_crc32 u_crc_high_a (
      .crc_in   (crc_low_a_s1),
      .beat_data(data_a_s1[PC_OUT_W-1:HALF_W]),
      .crc_out  (crc_a_s1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_running <= CRC_INIT;
    end else if (word_a_s1) begin
      crc_running <= crc_a_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2      <= 1'b0;
      header_s2     <= 1'b0;
      word_b_s2     <= 1'b0;
      word_count_s2 <= '0;
      release_s2    <= '0;
    end else begin
      valid_s2      <= valid_s1;
      header_s2     <= header_s1;
      word_b_s2     <= word_b_s1;
      word_count_s2 <= word_count_s1;
      release_s2    <= release_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      data_a_s2 <= data_a_s1;
      data_b_s2 <= data_b_s1;
      crc_s2    <= crc_a_s1;
    end
    if (trailer_s1) begin
      trailer_word_s2 <= trailer_word_s1;
    end
  end

  // Step the CRC over the second payload word of a trailer, then the trailer word
  // Three chained steps fit in this stage because the path runs from flop to flop with
  // nothing else on it.
  vhc_crc32 u_crc_low_b (
      .crc_in   (crc_s2),
      .beat_data(data_b_s2[HALF_W-1:0]),
      .crc_out  (crc_low_b_s2)
  );

  vhc_crc32 u_crc_high_b (
      .crc_in   (crc_low_b_s2),
      .beat_data(data_b_s2[PC_OUT_W-1:HALF_W]),
      .crc_out  (crc_high_b_s2)
  );

  assign crc_b_s2 = word_b_s2 ? crc_high_b_s2 : crc_s2;

  vhc_crc32 u_crc_trailer (
      .crc_in   (crc_b_s2),
      .beat_data(trailer_word_s2),
      .crc_out  (crc_trailer_s2)
  );

  assign final_s2 = '{trailer: trailer_word_s2, crc: ~crc_trailer_s2};
  assign final_word_s2 = '{first: 1'b0, last: 1'b1, data: final_s2};
  assign payload_word_s2 = '{first: 1'b0, last: 1'b0, data: data_b_s2};
  assign second_word_s2 = word_b_s2 ? payload_word_s2 : final_word_s2;

  // Drive the words, the final word last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_egress_word_count <= '0;
      pack_egress_release    <= '0;
    end else begin
      pack_egress_word_count <= word_count_s2;
      pack_egress_release    <= release_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      pack_egress_words[0] <= '{first: header_s2, last: 1'b0, data: data_a_s2};
      pack_egress_words[1] <= second_word_s2;
      pack_egress_words[2] <= final_word_s2;
    end
  end

endmodule
