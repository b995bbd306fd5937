// Compressor output room and word order proof

module pc_egress_fv
  import vhc_pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free input stream and view settings
    input logic                    s_axis_tvalid,
    input logic [     PC_IN_W-1:0] s_axis_tdata,
    input logic                    s_axis_tuser,
    input logic                    s_axis_tlast,
    input logic                    ctrl_enable,
    input logic                    ctrl_force_raw,
    input logic [PC_ROW_LEN_W-1:0] ctrl_row_len,

    // Free packer: which item leaves, how many words it completes and their data
    input logic [                   1:0]               pack_pick,
    input logic                                        pack_more,
    input logic [PC_WORDS_PER_CYCLE-1:0][PC_OUT_W-1:0] pack_data,

    // Free output handshake and choice of the watched word
    input logic       m_axis_tready,
    input logic       watch_pick,
    input logic [1:0] watch_slot
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned SUM_W = 12;
  localparam int unsigned INDEX_W = $clog2(PC_OUT_DEPTH);
  localparam int unsigned ROW_W = INDEX_W - 1;
  localparam int unsigned PREFETCH_DEPTH = 4;

  localparam logic [1:0] PICK_HEADER = 2'd1;
  localparam logic [1:0] PICK_SAMPLE = 2'd2;
  localparam logic [1:0] PICK_TRAILER = 2'd3;

  logic                                    s_axis_tready;
  logic                                    frame_valid;
  pc_frame_item_t                          frame_item;
  logic           [PC_CREDIT_RETURN_W-1:0] credit_return;
  logic           [   PC_WORD_COUNT_W-1:0] word_count;
  pc_out_word_t   [PC_WORDS_PER_CYCLE-1:0] words;
  logic           [   PC_WORD_COUNT_W-1:0] release_count;
  logic                                    m_axis_tvalid;
  logic           [          PC_OUT_W-1:0] m_axis_tdata;
  logic                                    m_axis_tuser;
  logic                                    m_axis_tlast;

  logic                                    reset_done = 1'b0;
  logic                                    handshake;
  logic           [           COUNT_W-1:0] headers_held;
  logic           [           COUNT_W-1:0] samples_held;
  logic           [           COUNT_W-1:0] trailers_held;
  logic           [             SUM_W-1:0] item_reserve;
  logic           [             SUM_W-1:0] pipeline_reserve;
  logic           [           COUNT_W-1:0] words_held;
  logic           [           COUNT_W-1:0] egress_words;
  logic                                    packet_open;
  logic                                    trailer_last;

  vhc_pc_frame #(
      .MAX_ROW_LEN(8)
  ) u_frame (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .s_axis_tvalid                (s_axis_tvalid),
      .s_axis_tready                (s_axis_tready),
      .s_axis_tdata                 (s_axis_tdata),
      .s_axis_tuser                 (s_axis_tuser),
      .s_axis_tlast                 (s_axis_tlast),
      .ctrl_frame_enable            (ctrl_enable),
      .ctrl_frame_force_raw         (ctrl_force_raw),
      .ctrl_frame_row_len           (ctrl_row_len),
      .egress_frame_credit_return   (credit_return),
      .frame_predict_valid          (frame_valid),
      .frame_predict_item           (frame_item),
      .frame_ctrl_view_open         (),
      .frame_ctrl_dropping          (),
      .frame_ctrl_idle              (),
      .frame_ctrl_event_view_in     (),
      .frame_ctrl_event_view_dropped(),
      .frame_ctrl_event_no_trailer  (),
      .frame_ctrl_event_long        (),
      .frame_ctrl_event_orphan      (),
      .frame_ctrl_event_sample_in   ()
  );

  vhc_pc_egress u_egress (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .pack_egress_word_count      (word_count),
      .pack_egress_words           (words),
      .pack_egress_release         (release_count),
      .m_axis_tvalid               (m_axis_tvalid),
      .m_axis_tready               (m_axis_tready),
      .m_axis_tdata                (m_axis_tdata),
      .m_axis_tuser                (m_axis_tuser),
      .m_axis_tlast                (m_axis_tlast),
      .egress_frame_credit_return  (credit_return),
      .egress_ctrl_empty           (),
      .egress_ctrl_event_word_out  (),
      .egress_ctrl_event_packet_out()
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end

  assign handshake = m_axis_tvalid && m_axis_tready;

  // Hold the items between frame and packer
  // Predictor, selector and coder are replaced by a pool from which the packer takes any item
  // kind still held, in any order and after any delay. The real pipeline is one of its orders.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      headers_held  <= '0;
      samples_held  <= '0;
      trailers_held <= '0;
    end else begin
      headers_held <= headers_held
          + COUNT_W'(frame_valid && frame_item.kind == PC_KIND_HEADER)
          - COUNT_W'(pack_pick == PICK_HEADER);
      samples_held <= samples_held
          + COUNT_W'(frame_valid && frame_item.kind == PC_KIND_SAMPLE)
          - COUNT_W'(pack_pick == PICK_SAMPLE);
      trailers_held <= trailers_held
          + COUNT_W'(frame_valid && frame_item.kind == PC_KIND_TRAILER)
          - COUNT_W'(pack_pick == PICK_TRAILER);
    end
  end

  // Keep the packet order of the items: a header opens a packet and a trailer closes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open  <= 1'b0;
      trailer_last <= 1'b0;
    end else begin
      trailer_last <= pack_pick == PICK_TRAILER;
      if (pack_pick == PICK_HEADER || pack_pick == PICK_TRAILER) begin
        packet_open <= pack_pick == PICK_HEADER;
      end
    end
  end

  always_comb begin
    if (pack_pick == PICK_HEADER) begin
      assume (headers_held != '0);
      assume (!packet_open);
    end
    if (pack_pick == PICK_SAMPLE) begin
      assume (samples_held != '0);
      assume (packet_open);
    end
    if (pack_pick == PICK_TRAILER) begin
      assume (trailers_held != '0);
      assume (packet_open);
    end
  end

  // Complete words as the packer does
  // A header gives its packet header word, a sample at most one payload word, and a trailer
  // one or two payload words and the final word.
  always_comb begin
    word_count = '0;
    release_count = '0;
    for (int slot = 0; slot < PC_WORDS_PER_CYCLE; slot++) begin
      words[slot] = '{first: 1'b0, last: 1'b0, data: pack_data[slot]};
    end
    case (pack_pick)
      PICK_HEADER: begin
        word_count = PC_WORD_COUNT_W'(1);
        release_count = PC_WORD_COUNT_W'(PC_RESERVE_BEAT);
        words[0].first = 1'b1;
      end
      PICK_SAMPLE: begin
        word_count = PC_WORD_COUNT_W'(pack_more);
        release_count = PC_WORD_COUNT_W'(PC_RESERVE_BEAT);
      end
      PICK_TRAILER: begin
        word_count = pack_more ? PC_WORD_COUNT_W'(3) : PC_WORD_COUNT_W'(2);
        release_count = PC_WORD_COUNT_W'(PC_RESERVE_TRAILER);
        words[1].last = !pack_more;
        words[2].last = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // Count the words in the output buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_held <= '0;
    end else begin
      words_held <= words_held + COUNT_W'(word_count) - COUNT_W'(handshake);
    end
  end

  assign egress_words = COUNT_W'(u_egress.skid_valid) + COUNT_W'(u_egress.ram_count)
      + COUNT_W'(u_egress.read_valid_s1) + COUNT_W'(u_egress.read_valid_s2)
      + COUNT_W'(u_egress.prefetch_count) + COUNT_W'(m_axis_tvalid);

  // Add up every reservation still out
  assign item_reserve = !frame_valid ? '0
      : (frame_item.kind == PC_KIND_TRAILER) ? SUM_W'(PC_RESERVE_TRAILER)
      : SUM_W'(PC_RESERVE_BEAT);
  assign pipeline_reserve = item_reserve + SUM_W'(headers_held) + SUM_W'(samples_held)
      + SUM_W'(PC_RESERVE_TRAILER) * SUM_W'(trailers_held);

  // Credits are conserved, and the frame unit never spends credit it lacks
  always_comb begin
    if (rst_n) begin
      assert (!frame_valid || (frame_item.kind != 2'd3));
      assert (SUM_W'(u_frame.credits) + pipeline_reserve + SUM_W'(words_held)
          + SUM_W'(credit_return) == SUM_W'(PC_CREDITS));
      assert (u_frame.credits <= PC_CREDIT_W'(PC_CREDITS));
      assert (!s_axis_tready || (u_frame.credits >= PC_CREDIT_W'(PC_RESERVE_MAX)));
      assert (!s_axis_tready || !u_frame.pending_header);
    end
  end

  // Output buffer and skid never overflow
  always_comb begin
    if (rst_n) begin
      assert (words_held == egress_words);
      assert (words_held <= COUNT_W'(PC_CREDITS));
      assert (u_egress.skid_count_next <= 3'(PC_OUT_SKID));
      assert (u_egress.ram_count <= 8'(PC_OUT_DEPTH));
      assert (u_egress.prefetch_reserved <= 3'(PREFETCH_DEPTH));
      assert (!u_egress.skid_valid || trailer_last || (u_egress.ram_count >= 8'(PC_OUT_DEPTH - 2)));
    end
  end

  // Banks never read and write one address in a cycle
  always_comb begin
    if (rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        assert (!(u_egress.bank_re[bank] && u_egress.bank_we[bank]
            && (u_egress.bank_waddr[bank] == u_egress.ram_read_index[INDEX_W-1:1])));
      end
    end
  end

  // Watch one word from the packer to the output
  logic                       watching;
  logic                       watched_left;
  pc_out_word_t               watched;
  logic         [COUNT_W-1:0] watched_ahead;
  logic                       watched_out;
  logic                       watch_start;

  assign watch_start = !watching && !watched_left && watch_pick
      && (PC_WORD_COUNT_W'(watch_slot) < word_count);
  assign watched_out = watching && handshake && (watched_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching      <= 1'b0;
      watched_left  <= 1'b0;
      watched_ahead <= '0;
    end else if (watch_start) begin
      watching      <= 1'b1;
      watched       <= words[watch_slot];
      watched_ahead <= words_held + COUNT_W'(watch_slot) - COUNT_W'(handshake);
    end else if (watching && handshake) begin
      if (watched_ahead == '0) begin
        watching     <= 1'b0;
        watched_left <= 1'b1;
      end else begin
        watched_ahead <= watched_ahead - 1'b1;
      end
    end
  end

  always_comb begin
    assume (watch_slot != 2'd3);
  end

  // Watched word leaves intact, after every word ahead of it
  always_comb begin
    if (rst_n && watched_out) begin
      assert (m_axis_tdata == watched.data);
      assert (m_axis_tuser == watched.first);
      assert (m_axis_tlast == watched.last);
    end
    if (rst_n && watching) begin
      assert (watched_ahead < words_held);
    end
  end

  // Locate the watched word: output register, prefetch buffer, bank read stages, banks, skid
  // These invariants close the induction. The banks hold the data and flops beside them the
  // flags.
  logic [        1:0] watched_flags;
  logic [COUNT_W-1:0] ahead_prefetch;
  logic [COUNT_W-1:0] ahead_s2;
  logic [COUNT_W-1:0] ahead_s1;
  logic [COUNT_W-1:0] ahead_ram;
  logic [COUNT_W-1:0] ahead_skid;
  logic [INDEX_W-1:0] ram_slot;
  logic [  ROW_W-1:0] ram_row;
  logic [        1:0] prefetch_slot;
  logic [INDEX_W-1:0] s1_index;
  logic [INDEX_W-1:0] s2_index;

  assign ahead_prefetch = COUNT_W'(m_axis_tvalid);
  assign ahead_s2 = ahead_prefetch + COUNT_W'(u_egress.prefetch_count);
  assign ahead_s1 = ahead_s2 + COUNT_W'(u_egress.read_valid_s2);
  assign ahead_ram = ahead_s1 + COUNT_W'(u_egress.read_valid_s1);
  assign ahead_skid = ahead_ram + COUNT_W'(u_egress.ram_count);
  assign prefetch_slot = u_egress.prefetch_read_index + 2'(watched_ahead - ahead_prefetch);
  assign ram_slot = u_egress.ram_read_index + INDEX_W'(watched_ahead - ahead_ram);
  assign ram_row = ram_slot[INDEX_W-1:1];
  assign s1_index = u_egress.ram_read_index - 1'b1;
  assign s2_index = s1_index - INDEX_W'(u_egress.read_valid_s1);
  assign watched_flags = {watched.first, watched.last};

  always_comb begin
    if (rst_n) begin
      assert (u_egress.prefetch_count <= 3'(PREFETCH_DEPTH));
      assert (INDEX_W'(u_egress.ram_write_index - u_egress.ram_read_index)
          == INDEX_W'(u_egress.ram_count));
      assert (2'(u_egress.prefetch_write_index - u_egress.prefetch_read_index)
          == 2'(u_egress.prefetch_count));
      assert (!u_egress.read_valid_s1 || (u_egress.read_bank_s1 == s1_index[0]));
      assert (!u_egress.read_valid_s2 || (u_egress.read_bank_s2 == s2_index[0]));
      assert (u_egress.g_bank[0].u_bank.read_valid_s1
          == (u_egress.read_valid_s1 && !u_egress.read_bank_s1));
      assert (u_egress.g_bank[1].u_bank.read_valid_s1
          == (u_egress.read_valid_s1 && u_egress.read_bank_s1));
    end

    if (rst_n && watching) begin
      if (watched_ahead < ahead_prefetch) begin
        assert (m_axis_tdata == watched.data);
        assert (m_axis_tuser == watched.first);
        assert (m_axis_tlast == watched.last);
      end else if (watched_ahead < ahead_s2) begin
        assert (u_egress.prefetch_entries[prefetch_slot] == watched);
      end else if (watched_ahead < ahead_s1) begin
        assert (u_egress.read_flags_s2 == watched_flags);
        if (u_egress.read_bank_s2) begin
          assert (u_egress.g_bank[1].u_bank.rdata == watched.data);
        end else begin
          assert (u_egress.g_bank[0].u_bank.rdata == watched.data);
        end
      end else if (watched_ahead < ahead_ram) begin
        assert (u_egress.read_flags_s1 == watched_flags);
        if (u_egress.read_bank_s1) begin
          assert (u_egress.g_bank[1].u_bank.g_flops.read_data_s1 == watched.data);
        end else begin
          assert (u_egress.g_bank[0].u_bank.g_flops.read_data_s1 == watched.data);
        end
      end else if (watched_ahead < ahead_skid) begin
        assert (u_egress.flag_entries[ram_slot] == watched_flags);
        if (ram_slot[0]) begin
          assert (u_egress.g_bank[1].u_bank.g_flops.memory[ram_row] == watched.data);
        end else begin
          assert (u_egress.g_bank[0].u_bank.g_flops.memory[ram_row] == watched.data);
        end
      end else begin
        assert (u_egress.skid_valid);
        assert (u_egress.skid_word == watched);
      end
    end
  end

endmodule
