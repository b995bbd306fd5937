// Output FIFO and credit proof harness

module egress_fv
  import vhc_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input cfg_t        cfg,
    input logic        ingest_valid,
    input beat_t       ingest_beat,
    input tbl_rd_rsp_t table_rsp,
    input logic        handler_valid,
    input out_beat_t   handler_beat,
    input logic        m_axis_tready,
    input logic        correct_watch_pick,
    input logic        egress_watch_pick
);

  // The datapath takes 14 cycles from an accepted beat to its output
  localparam int unsigned CORRECT_LATENCY = 14;
  localparam int unsigned CREDIT_W = $clog2(EGRESS_FIFO_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(EGRESS_FIFO_DEPTH) + 1;
  localparam int unsigned INDEX_W = $clog2(EGRESS_FIFO_DEPTH);
  localparam int unsigned TOTAL_W = 11;
  localparam int unsigned AGE_W = 5;
  localparam int unsigned PREFETCH_DEPTH = 4;

  // The handler is proved to hold at most a row less one beat plus its five read stages
  localparam int unsigned HANDLER_LIMIT = ROW_LEN + 5;

  logic                              ingest_ready;
  tbl_rd_req_t                       table_req;
  logic                              correct_valid;
  out_beat_t                         correct_beat;
  logic                              credit;
  tap_t                              tap;
  events_t                           correct_events;
  logic                              m_axis_tvalid;
  logic        [         AXIS_W-1:0] m_axis_tdata;
  logic                              m_axis_tuser;
  logic                              m_axis_tlast;
  events_t                           egress_events;
  logic                              egress_empty;

  logic                              reset_done = 1'b0;
  logic                              out_of_reset;
  logic                              accept;
  logic                              handshake;
  logic        [CORRECT_LATENCY-1:0] accept_history;
  logic        [        TOTAL_W-1:0] in_handler;
  logic        [        TOTAL_W-1:0] in_correct;
  logic        [        TOTAL_W-1:0] reserved_total;

  vhc_correct #(
      .NUM_SETS(1),
      .NUM_CONV(2)
  ) u_correct (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_correct_cfg     (cfg),
      .ingest_correct_valid (ingest_valid),
      .ingest_correct_beat  (ingest_beat),
      .correct_ingest_ready (ingest_ready),
      .correct_table_req    (table_req),
      .table_correct_rsp    (table_rsp),
      .correct_egress_valid (correct_valid),
      .correct_egress_beat  (correct_beat),
      .egress_correct_credit(credit),
      .correct_engine_tap   (tap),
      .correct_ctrl_events  (correct_events)
  );

  vhc_egress u_egress (
      .clk                  (clk),
      .rst_n                (rst_n),
      .correct_egress_valid (handler_valid),
      .correct_egress_beat  (handler_beat),
      .egress_correct_credit(credit),
      .m_axis_tvalid        (m_axis_tvalid),
      .m_axis_tready        (m_axis_tready),
      .m_axis_tdata         (m_axis_tdata),
      .m_axis_tuser         (m_axis_tuser),
      .m_axis_tlast         (m_axis_tlast),
      .egress_ctrl_events   (egress_events),
      .egress_ctrl_empty    (egress_empty)
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done   <= 1'b1;
    out_of_reset <= rst_n;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end

  assign accept    = ingest_valid && ingest_ready;
  assign handshake = m_axis_tvalid && m_axis_tready;

  // Stand in for the bad-channel handler
  // The handler is proved on its own to keep every beat, in order, and never to send a beat
  // it does not hold. Here it is any delay that obeys the last rule.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_handler <= '0;
    end else begin
      in_handler <= in_handler + TOTAL_W'(correct_valid) - TOTAL_W'(handler_valid);
    end
  end

  always_comb begin
    assume (!handler_valid || (in_handler != '0));
    assume (in_handler <= TOTAL_W'(HANDLER_LIMIT));
    assume (handler_beat.kind inside {BEAT_SAMPLE, BEAT_HEADER, BEAT_TRAILER});
  end

  // Follow accepted beats through the fixed-latency datapath
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_history <= '0;
    end else begin
      accept_history <= {accept_history[CORRECT_LATENCY-2:0], accept};
    end
  end

  always_comb begin
    in_correct = '0;
    for (int stage = 0; stage < CORRECT_LATENCY; stage++) begin
      in_correct = in_correct + TOTAL_W'(accept_history[stage]);
    end
  end

  // Count every beat that holds a credit
  assign reserved_total = TOTAL_W'(u_correct.credit_count) + in_correct + in_handler
      + TOTAL_W'(u_egress.fifo_count) + TOTAL_W'(m_axis_tvalid) + TOTAL_W'(credit);

  // Credits are conserved and never over or under counted
  always_comb begin
    if (rst_n) begin
      assert (reserved_total == TOTAL_W'(EGRESS_FIFO_DEPTH));
      assert (in_handler <= TOTAL_W'(EGRESS_FIFO_DEPTH));
      assert (u_correct.credit_count <= CREDIT_W'(EGRESS_FIFO_DEPTH));
      assert (!ingest_ready || (u_correct.credit_count != '0));
      assert (!handler_valid || u_egress.fifo_push_ready);
      assert (u_egress.fifo_count <= COUNT_W'(EGRESS_FIFO_DEPTH));
    end
  end

  // Datapath keeps every beat, with a fixed latency
  always_comb begin
    if (rst_n) begin
      assert (correct_valid == accept_history[CORRECT_LATENCY-1]);
      assert (u_correct.stage_valid == accept_history[CORRECT_LATENCY-2:0]);
    end
  end

  // Watch one accepted beat through the datapath
  logic              correct_watching;
  logic  [AGE_W-1:0] correct_age;
  beat_t             correct_watched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      correct_watching <= 1'b0;
      correct_age      <= '0;
    end else if (!correct_watching && accept && correct_watch_pick) begin
      correct_watching <= 1'b1;
      correct_age      <= AGE_W'(1);
      correct_watched  <= ingest_beat;
    end else if (correct_watching) begin
      correct_age <= correct_age + 1'b1;
      if (correct_age == AGE_W'(CORRECT_LATENCY)) begin
        correct_watching <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && correct_watching && (correct_age == AGE_W'(CORRECT_LATENCY))) begin
      assert (correct_valid);
      assert (correct_beat.kind == correct_watched.kind);
      assert (correct_beat.chan == correct_watched.chan);
      assert (!(correct_watched.kind == BEAT_HEADER) || (correct_beat.data == correct_watched.data));
    end
  end

  // Watch one beat pushed into the output FIFO
  logic                    egress_watching;
  logic                    egress_left;
  out_beat_t               egress_watched;
  logic      [COUNT_W-1:0] egress_ahead;
  logic                    egress_out;

  assign egress_out = egress_watching && handshake && (egress_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      egress_watching <= 1'b0;
      egress_left     <= 1'b0;
      egress_ahead    <= '0;
    end else if (!egress_watching && !egress_left && handler_valid && egress_watch_pick) begin
      egress_watching <= 1'b1;
      egress_watched <= handler_beat;
      egress_ahead <= COUNT_W'(u_egress.fifo_count) + COUNT_W'(m_axis_tvalid) - COUNT_W'(handshake);
    end else if (egress_watching && handshake) begin
      if (egress_ahead == '0) begin
        egress_watching <= 1'b0;
        egress_left     <= 1'b1;
      end else begin
        egress_ahead <= egress_ahead - 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && egress_out) begin
      assert (m_axis_tdata == egress_watched.data);
      assert (m_axis_tuser == (egress_watched.kind == BEAT_HEADER));
      assert (m_axis_tlast == (egress_watched.kind == BEAT_TRAILER));
    end
    if (rst_n && egress_watching) begin
      assert (egress_ahead < COUNT_W'(u_egress.fifo_count) + COUNT_W'(m_axis_tvalid));
    end
  end

  // Keep the datapath going while the output is always ready
  logic ready_always;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_always <= 1'b1;
    end else if (!m_axis_tready) begin
      ready_always <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n && out_of_reset && ready_always) begin
      assert (ingest_ready);
      assert (u_egress.fifo_count <= COUNT_W'(PREFETCH_DEPTH));
    end
  end

  // Output follows the AXI4-Stream rules
  logic              stalled_q;
  logic [AXIS_W+1:0] payload_q;

  always_ff @(posedge clk) begin
    stalled_q <= rst_n && m_axis_tvalid && !m_axis_tready;
    payload_q <= {m_axis_tdata, m_axis_tuser, m_axis_tlast};
  end

  always_comb begin
    if (rst_n && stalled_q) begin
      assert (m_axis_tvalid);
      assert ({m_axis_tdata, m_axis_tuser, m_axis_tlast} == payload_q);
    end
    if (rst_n && m_axis_tvalid) begin
      assert (!(m_axis_tuser && m_axis_tlast));
    end
    if (rst_n && !out_of_reset) begin
      assert (!m_axis_tvalid);
    end
  end

  // Internal invariants of the datapath that close the induction
  always_comb begin
    if (rst_n) begin
      assert (u_correct.u_slice_gain_mul.valid_s1 == accept_history[8]);
      assert (u_correct.product1_valid_s9 == accept_history[9]);
      assert (u_correct.u_chan_gain_mul.valid_s1 == accept_history[11]);
      assert (u_correct.product2_valid_s12 == accept_history[12]);
      assert (u_correct.out_valid_s13 == accept_history[13]);
      assert (!out_of_reset || (ingest_ready == (u_correct.credit_count != '0)));
    end
    if (rst_n && correct_watching) begin
      assert (correct_age >= AGE_W'(1) && correct_age <= AGE_W'(CORRECT_LATENCY));
      assert (accept_history[correct_age-1]);
      if (correct_age <= AGE_W'(TBL_RD_LAT + 1)) begin
        assert (u_correct.beat_delay[correct_age-1] == correct_watched);
      end else if (correct_age == AGE_W'(TBL_RD_LAT + 2)) begin
        assert (u_correct.beat_s5 == correct_watched);
      end else if (correct_age <= AGE_W'(CORRECT_LATENCY - 1)) begin
        assert (u_correct.context_pipe[correct_age-1].kind == correct_watched.kind);
        assert (u_correct.context_pipe[correct_age-1].chan == correct_watched.chan);
        assert (!(correct_watched.kind == BEAT_HEADER)
            || (u_correct.context_pipe[correct_age-1].word == correct_watched.data));
      end
    end
  end

  // Internal invariants of the output FIFO that close the induction
  logic [                  COUNT_W-1:0] ram_count;
  logic [                  COUNT_W-1:0] prefetch_count;
  logic [                  COUNT_W-1:0] in_flight;
  logic [                  COUNT_W-1:0] fifo_ahead;
  logic [                  COUNT_W-1:0] behind_prefetch;
  logic [                  INDEX_W-1:0] ram_slot;
  logic [                          1:0] prefetch_slot;
  logic [$bits(beat_kind_e)+AXIS_W-1:0] watched_entry;

  assign ram_count = COUNT_W'(u_egress.u_fifo.g_ram.ram_count);
  assign prefetch_count = COUNT_W'(u_egress.u_fifo.g_ram.prefetch_count);
  assign in_flight = COUNT_W'(u_egress.u_fifo.g_ram.read_valid_s1)
      + COUNT_W'(u_egress.u_fifo.g_ram.read_valid_s2);
  assign fifo_ahead = egress_ahead - COUNT_W'(m_axis_tvalid);
  assign behind_prefetch = fifo_ahead - prefetch_count;
  assign prefetch_slot = u_egress.u_fifo.g_ram.prefetch_read_index + 2'(fifo_ahead);
  assign ram_slot = u_egress.u_fifo.g_ram.ram_read_index + INDEX_W'(behind_prefetch - in_flight);
  assign watched_entry = {egress_watched.kind, egress_watched.data};

  always_comb begin
    if (rst_n) begin
      assert (ram_count <= COUNT_W'(EGRESS_FIFO_DEPTH));
      assert (COUNT_W'(u_egress.fifo_count) == ram_count + prefetch_count + in_flight);
      assert (prefetch_count + in_flight <= COUNT_W'(PREFETCH_DEPTH));
      assert (INDEX_W'(u_egress.u_fifo.g_ram.ram_write_index - u_egress.u_fifo.g_ram.ram_read_index)
          == INDEX_W'(ram_count));
      assert (2'(u_egress.u_fifo.g_ram.prefetch_write_index
          - u_egress.u_fifo.g_ram.prefetch_read_index) == 2'(prefetch_count));
      assert (u_egress.u_fifo.g_ram.u_storage.read_valid_s1 == u_egress.u_fifo.g_ram.read_valid_s1);
      assert (!u_egress.u_fifo.g_ram.read_valid_s1 || !u_egress.u_fifo.g_ram.read_valid_s2
          || (u_egress.u_fifo.g_ram.prefetch_count != 3'(PREFETCH_DEPTH)));
      assert (!out_of_reset
          || (u_egress.fifo_push_ready == (u_egress.fifo_count != COUNT_W'(EGRESS_FIFO_DEPTH))));
    end

    // Locate the watched beat: output register, prefetch buffer, RAM output stages, then RAM
    if (rst_n && egress_watching) begin
      assert (egress_watched.kind inside {BEAT_SAMPLE, BEAT_HEADER, BEAT_TRAILER});
      if (m_axis_tvalid && (egress_ahead == '0)) begin
        assert (m_axis_tdata == egress_watched.data);
        assert (m_axis_tuser == (egress_watched.kind == BEAT_HEADER));
        assert (m_axis_tlast == (egress_watched.kind == BEAT_TRAILER));
      end else if (fifo_ahead < prefetch_count) begin
        assert (u_egress.u_fifo.g_ram.prefetch_entries[prefetch_slot] == watched_entry);
      end else if (u_egress.u_fifo.g_ram.read_valid_s2 && (behind_prefetch == '0)) begin
        assert (u_egress.u_fifo.g_ram.u_storage.rdata == watched_entry);
      end else if (u_egress.u_fifo.g_ram.read_valid_s1
          && (behind_prefetch == COUNT_W'(u_egress.u_fifo.g_ram.read_valid_s2))) begin
        assert (u_egress.u_fifo.g_ram.u_storage.g_flops.read_data_s1 == watched_entry);
      end else begin
        assert (u_egress.u_fifo.g_ram.u_storage.g_flops.memory[ram_slot] == watched_entry);
      end
    end
  end

endmodule
