// Bad-channel handler stream proof harness

module badchan_fv
  import vhc_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input cfg_t                    cfg,
    input logic                    in_valid,
    input beat_kind_e              in_kind,
    input logic       [CHAN_W-1:0] in_frame_chan,
    input logic       [      31:0] in_data,
    input logic                    watch_pick
);

  localparam int unsigned PTR_W = $clog2(ROW_LEN) + 1;
  localparam int unsigned COUNT_W = 9;
  localparam int unsigned READ_LATENCY = 5;
  localparam int unsigned ENTRY_W = $bits(out_beat_t) + 1 + $clog2(ROW_LEN);

  // Cycles from the beat that releases a beat to that beat leaving. The released beat sits at
  // most ROW_LEN - 2 reads behind the read pointer, is read in the cycle after, and then takes
  // the five read stages.
  localparam int unsigned DRAIN_LIMIT = ROW_LEN - 1 + READ_LATENCY;

  // Flags that the handler passes unchanged: SAT_IN, STUCK, TAG_ERR, UNCAL, BAD, SAT_OUT
  localparam logic [31:0] KEPT_FLAGS = 32'h3F00_0000;

  out_beat_t               in_beat;
  logic                    out_valid;
  out_beat_t               out_beat;
  events_t                 events;
  logic                    reset_done = 1'b0;
  logic      [   CHAN_W:0] sample_count;
  logic                    in_release;
  logic      [COUNT_W-1:0] outstanding;
  logic                    watching;
  logic                    watched_left;
  out_beat_t               watched_beat;
  logic      [ENTRY_W-1:0] watched_entry;
  logic      [COUNT_W-1:0] watched_ahead;
  logic                    watched_out;
  logic                    watched_released;
  logic      [COUNT_W-1:0] watched_wait;
  out_smp_t                watched_sample;
  out_smp_t                out_sample;
  logic                    watched_bad;
  logic      [  PTR_W-1:0] stored;
  logic      [  PTR_W-1:0] released;

  vhc_badchan u_badchan (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_badchan_cfg     (cfg),
      .correct_badchan_valid(in_valid),
      .correct_badchan_beat (in_beat),
      .badchan_egress_valid (out_valid),
      .badchan_egress_beat  (out_beat),
      .badchan_ctrl_events  (events)
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end

  // Drive beats in the datapath's framing
  // Samples carry the channel numbers 0, 1, 2 and on since the last header or trailer, at
  // most one full view of them. Frame beats carry any channel and any word.
  assign in_beat = '{
          kind: in_kind,
          chan: (in_kind == BEAT_SAMPLE) ? sample_count[CHAN_W-1:0] : in_frame_chan,
          data: in_data
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_count <= '0;
    end else if (in_valid) begin
      sample_count <= (in_kind == BEAT_SAMPLE) ? sample_count + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (in_kind inside {BEAT_SAMPLE, BEAT_HEADER, BEAT_TRAILER});
    assume (!(in_valid && (in_kind == BEAT_SAMPLE)) || !sample_count[CHAN_W]);
    assume (!(in_kind == BEAT_SAMPLE) || !in_data[31] && !in_data[30]);
  end

  assign in_release = in_valid && ((in_kind != BEAT_SAMPLE) || (sample_count[COLUMN_W-1:0] == '1));

  // Count beats inside the handler
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + COUNT_W'(in_valid) - COUNT_W'(out_valid);
    end
  end

  // Watch one arbitrary beat
  assign watched_out = watching && out_valid && (watched_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching         <= 1'b0;
      watched_left     <= 1'b0;
      watched_ahead    <= '0;
      watched_released <= 1'b0;
      watched_wait     <= '0;
    end else if (!watching && !watched_left && in_valid && watch_pick) begin
      watching         <= 1'b1;
      watched_beat     <= in_beat;
      watched_entry    <= u_badchan.entry_wdata;
      watched_ahead    <= outstanding - COUNT_W'(out_valid);
      watched_released <= in_release;
      watched_wait     <= COUNT_W'(in_release);
    end else if (watching) begin
      if (out_valid) begin
        if (watched_ahead == '0) begin
          watching     <= 1'b0;
          watched_left <= 1'b1;
        end else begin
          watched_ahead <= watched_ahead - 1'b1;
        end
      end
      if (in_release) begin
        watched_released <= 1'b1;
      end
      if (watched_released || in_release) begin
        watched_wait <= watched_wait + 1'b1;
      end
    end
  end

  assign watched_sample = out_smp_t'(watched_beat.data);
  assign out_sample = out_smp_t'(out_beat.data);
  assign watched_bad = watched_sample.flags.bad || watched_sample.flags.stuck
      || watched_sample.flags.tag_err;

  // Row buffer never overflows
  assign stored = u_badchan.write_ptr - u_badchan.read_ptr;
  assign released = u_badchan.release_ptr - u_badchan.read_ptr;

  always_comb begin
    if (rst_n) begin
      assert (stored <= PTR_W'(ROW_LEN - 1));
      assert (released <= stored);
      assert (outstanding <= COUNT_W'(ROW_LEN + READ_LATENCY));
      assert (!out_valid || (outstanding != '0));
    end
  end

  // Watched beat leaves once, in its place, with its framing
  always_comb begin
    if (rst_n && watched_out) begin
      assert (out_beat.kind == watched_beat.kind);
      assert (out_beat.chan == watched_beat.chan);
      if (watched_beat.kind != BEAT_SAMPLE) begin
        assert (out_beat.data == watched_beat.data);
      end else begin
        assert (((out_beat.data ^ watched_beat.data) & KEPT_FLAGS) == '0);
        assert (out_sample.flags.interp || (out_sample.value == watched_sample.value));
        assert (!(out_sample.flags.interp || out_sample.flags.interp_fail) || watched_bad);
        assert (!(out_sample.flags.interp && out_sample.flags.interp_fail));
      end
    end
    if (rst_n && watching) begin
      assert (watched_ahead < outstanding);
    end
  end

  // Released beat leaves within the drain limit
  always_comb begin
    if (rst_n && watching) begin
      assert (watched_wait <= COUNT_W'(DRAIN_LIMIT));
    end
  end

  // Internal invariants that close the induction
  // Beats in the read pipeline, counted from the output end
  logic [COUNT_W-1:0] through_s5;
  logic [COUNT_W-1:0] through_s4;
  logic [COUNT_W-1:0] through_s3;
  logic [COUNT_W-1:0] through_s2;
  logic [COUNT_W-1:0] through_s1;
  logic [COUNT_W-1:0] watched_offset;
  logic [COUNT_W-1:0] watched_remaining;
  logic [  PTR_W-1:0] watched_slot;
  logic [ENTRY_W-1:0] watched_word;

  assign through_s5 = COUNT_W'(u_badchan.out_valid_s5);
  assign through_s4 = through_s5 + COUNT_W'(u_badchan.valid_s4);
  assign through_s3 = through_s4 + COUNT_W'(u_badchan.valid_s3);
  assign through_s2 = through_s3 + COUNT_W'(u_badchan.read_valid_s2);
  assign through_s1 = through_s2 + COUNT_W'(u_badchan.read_valid_s1);
  assign watched_offset = watched_ahead - through_s1;
  assign watched_slot = u_badchan.read_ptr + PTR_W'(watched_offset);
  assign watched_word = u_badchan.u_buffer.g_flops.memory[watched_slot[PTR_W-2:0]];

  // Count cycles until the watched beat leaves, once it is released
  always_comb begin
    if (watched_ahead < through_s5) begin
      watched_remaining = '0;
    end else if (watched_ahead < through_s4) begin
      watched_remaining = COUNT_W'(1);
    end else if (watched_ahead < through_s3) begin
      watched_remaining = COUNT_W'(2);
    end else if (watched_ahead < through_s2) begin
      watched_remaining = COUNT_W'(3);
    end else if (watched_ahead < through_s1) begin
      watched_remaining = COUNT_W'(4);
    end else begin
      watched_remaining = watched_offset + COUNT_W'(READ_LATENCY);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (PTR_W'(u_badchan.write_ptr - u_badchan.release_ptr)
          == PTR_W'(sample_count[COLUMN_W-1:0]));
      assert (outstanding == COUNT_W'(stored) + through_s1);
      assert (u_badchan.u_buffer.read_valid_s1 == u_badchan.read_valid_s1);
    end

    // Locate the watched beat: output stages, RAM output stages, then the buffer
    if (rst_n && watching) begin
      if (watched_ahead < through_s5) begin
        assert (u_badchan.out_valid_s5);
      end else if (watched_ahead < through_s4) begin
        assert (u_badchan.beat_s4 == watched_beat);
        assert (u_badchan.bad_s4 == watched_entry[$clog2(ROW_LEN)]);
      end else if (watched_ahead < through_s3) begin
        assert (u_badchan.beat_s3 == watched_beat);
        assert (u_badchan.bad_s3 == watched_entry[$clog2(ROW_LEN)]);
      end else if (watched_ahead < through_s2) begin
        assert (u_badchan.buffer_rdata == watched_entry);
      end else if (watched_ahead < through_s1) begin
        assert (u_badchan.u_buffer.g_flops.read_data_s1 == watched_entry);
      end else begin
        assert (watched_word == watched_entry);
        assert (watched_offset < COUNT_W'(stored));
        assert (watched_released == (watched_offset < COUNT_W'(released)));
      end
      assert (watched_released || (watched_wait == '0));
      assert (!watched_released || (watched_wait + watched_remaining <= COUNT_W'(DRAIN_LIMIT)));
      assert (watched_entry[ENTRY_W-1-:$bits(out_beat_t)] == watched_beat);
      assert (watched_entry[$clog2(
          ROW_LEN
      )] == ((watched_beat.kind == BEAT_SAMPLE) && watched_bad));
      assert (watched_beat.kind inside {BEAT_SAMPLE, BEAT_HEADER, BEAT_TRAILER});
      assert (!(watched_beat.kind == BEAT_SAMPLE)
          || !watched_sample.flags.interp && !watched_sample.flags.interp_fail);
    end
  end

endmodule
