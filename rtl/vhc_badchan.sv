// Bad-channel handler

module vhc_badchan
  import vhc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the interpolation enable is read here
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t ctrl_badchan_cfg,
    // verilator lint_on UNUSEDSIGNAL

    input logic      correct_badchan_valid,
    input out_beat_t correct_badchan_beat,

    output logic      badchan_egress_valid,
    output out_beat_t badchan_egress_beat,

    output events_t badchan_ctrl_events
);

  // Stages: s0 writes the arriving beat and issues the read of the oldest released
  // beat, the beat returns at s2 and reads its run end, which returns at s4, where
  // the value is replaced, and s5 drives the outputs.
  localparam int unsigned BUFFER_DEPTH = ROW_LEN;
  localparam int unsigned ADDR_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  // A row holds at most 64 runs and the buffer fewer than 128 beats, so a run number comes
  // round again only long after every sample of its earlier run has read the run end.
  localparam int unsigned RUN_DEPTH = ROW_LEN;
  localparam int unsigned RUN_W = $clog2(RUN_DEPTH);

  typedef struct packed {
    beat_kind_e        kind;
    logic [CHAN_W-1:0] chan;
    logic [31:0]       data;
    logic              bad;
    logic [RUN_W-1:0]  run;
  } entry_t;

  typedef struct packed {
    logic                    found;
    logic signed [OUT_W-1:0] value;
  } run_end_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);
  localparam int unsigned RUN_END_W = $bits(run_end_t);

  out_smp_t                    in_sample;
  logic                        in_is_sample;
  logic                        in_is_frame;
  logic                        in_bad;
  logic                        in_row_end;
  logic                        in_release;
  logic                        run_open;
  logic        [    RUN_W-1:0] run_count;
  logic                        run_start;
  logic        [    RUN_W-1:0] sample_run;
  logic                        run_close_found;
  logic                        run_close_missing;
  logic                        run_end_we;
  run_end_t                    run_end_wdata;
  entry_t                      entry_wdata;

  logic        [    PTR_W-1:0] write_ptr;
  logic        [    PTR_W-1:0] release_ptr;
  logic        [    PTR_W-1:0] release_ptr_next;
  logic        [    PTR_W-1:0] read_ptr;
  logic                        read_enable;

  logic                        read_valid_s1;
  logic                        read_valid_s2;
  logic        [  ENTRY_W-1:0] buffer_rdata;
  entry_t                      entry_s2;
  logic                        run_end_re;

  logic                        valid_s3;
  out_beat_t                   beat_s3;
  logic                        bad_s3;
  logic                        valid_s4;
  out_beat_t                   beat_s4;
  logic                        bad_s4;
  logic        [RUN_END_W-1:0] run_end_rdata;
  run_end_t                    right_s4;
  out_smp_t                    sample_s4;
  logic                        sample_beat_s4;
  logic                        row_end_s4;
  logic                        view_interp;
  logic                        view_interp_s4;
  logic                        left_found;
  logic signed [    OUT_W-1:0] left_value;
  // The halving drops the low bit of the sum
  // verilator lint_off UNUSEDSIGNAL
  logic        [      OUT_W:0] pair_sum_s4;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [    OUT_W-1:0] average_s4;
  logic                        replace_s4;
  logic                        fail_s4;
  out_smp_t                    out_sample_s4;
  logic        [         31:0] out_data_s4;

  logic                        out_valid_s5;
  beat_kind_e                  kind_s5;
  logic        [   CHAN_W-1:0] chan_s5;
  logic        [         31:0] data_s5;
  logic                        interp_fail_s5;

  // Classify arriving beat
  assign in_sample = out_smp_t'(correct_badchan_beat.data);
  assign in_is_sample = correct_badchan_valid && correct_badchan_beat.kind == BEAT_SAMPLE;
  assign in_is_frame = correct_badchan_valid && correct_badchan_beat.kind != BEAT_SAMPLE;
  assign in_bad = in_is_sample && (in_sample.flags.bad || in_sample.flags.stuck
      || in_sample.flags.tag_err);
  assign in_row_end = in_is_sample && (correct_badchan_beat.chan[COLUMN_W-1:0] == '1);
  assign in_release = in_row_end || in_is_frame;

  // Number runs of bad samples
  // A run is open while the last sample written in the current row was bad. The good sample
  // that follows it, or the row end, records the run's right neighbour.
  assign run_start = in_bad && !run_open;
  assign sample_run = run_start ? run_count + 1'b1 : run_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count <= '0;
    end else if (run_start) begin
      run_count <= sample_run;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open <= 1'b0;
    end else if (correct_badchan_valid) begin
      run_open <= in_bad && !in_row_end;
    end
  end

  // Record run end
  assign run_close_found   = in_is_sample && !in_bad && run_open;
  assign run_close_missing = (in_row_end && in_bad) || (in_is_frame && run_open);
  assign run_end_we        = run_close_found || run_close_missing;
  assign run_end_wdata     = '{found: run_close_found, value: in_sample.value};

  vhc_ram_1r1w #(
      .DEPTH(RUN_DEPTH),
      .WIDTH(RUN_END_W)
  ) u_run_end (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (run_end_re),
      .raddr(entry_s2.run),
      .rdata(run_end_rdata),
      .we   (run_end_we),
      .waddr(sample_run),
      .wdata(run_end_wdata)
  );

  // Write every beat into the row buffer
  assign entry_wdata = '{
          kind: correct_badchan_beat.kind,
          chan: correct_badchan_beat.chan,
          data: correct_badchan_beat.data,
          bad: in_bad,
          run: sample_run
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (correct_badchan_valid) begin
      write_ptr <= write_ptr + 1'b1;
    end
  end

  // Release beats up to a row end, header or trailer
  assign release_ptr_next = in_release ? write_ptr + 1'b1 : release_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ptr <= '0;
    end else if (in_release) begin
      release_ptr <= release_ptr_next;
    end
  end

  // Read oldest released beat
  // A release takes effect in its own cycle, which keeps at most BUFFER_DEPTH - 1 beats
  // stored, so a read and a write never meet on one word. The beat written in this
  // cycle is read from the next cycle on.
  assign read_enable = (read_ptr != release_ptr_next) && (read_ptr != write_ptr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= '0;
    end else if (read_enable) begin
      read_ptr <= read_ptr + 1'b1;
    end
  end

  vhc_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read_enable),
      .raddr(read_ptr[ADDR_W-1:0]),
      .rdata(buffer_rdata),
      .we   (correct_badchan_valid),
      .waddr(write_ptr[ADDR_W-1:0]),
      .wdata(entry_wdata)
  );

  // Track reads in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_valid_s2 <= 1'b0;
      valid_s3      <= 1'b0;
      valid_s4      <= 1'b0;
    end else begin
      read_valid_s1 <= read_enable;
      read_valid_s2 <= read_valid_s1;
      valid_s3      <= read_valid_s2;
      valid_s4      <= valid_s3;
    end
  end

  // Look up run end of a bad sample
  assign entry_s2   = entry_t'(buffer_rdata);
  assign run_end_re = read_valid_s2 && entry_s2.bad;

  always_ff @(posedge clk) begin
    if (read_valid_s2) begin
      beat_s3 <= '{kind: entry_s2.kind, chan: entry_s2.chan, data: entry_s2.data};
      bad_s3  <= entry_s2.bad;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      beat_s4 <= beat_s3;
      bad_s4  <= bad_s3;
    end
  end

  // Sample enable once per view at its header
  assign view_interp_s4 = (beat_s4.kind == BEAT_HEADER) ? ctrl_badchan_cfg.interp_enable
      : view_interp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_interp <= 1'b0;
    end else if (valid_s4 && beat_s4.kind == BEAT_HEADER) begin
      view_interp <= view_interp_s4;
    end
  end

  // Follow last good value of the row
  assign sample_s4      = out_smp_t'(beat_s4.data);
  assign sample_beat_s4 = beat_s4.kind == BEAT_SAMPLE;
  assign row_end_s4     = beat_s4.chan[COLUMN_W-1:0] == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_found <= 1'b0;
    end else if (valid_s4) begin
      left_found <= sample_beat_s4 && !row_end_s4 && (left_found || !bad_s4);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4 && sample_beat_s4 && !bad_s4) begin
      left_value <= sample_s4.value;
    end
  end

  // Replace bad sample
  assign right_s4 = run_end_t'(run_end_rdata);
  assign pair_sum_s4 = {left_value[OUT_W-1], left_value} + {right_s4.value[OUT_W-1], right_s4.value}
      + (OUT_W + 1)'(1);
  assign average_s4 = signed'(pair_sum_s4[OUT_W:1]);
  assign replace_s4 = bad_s4 && view_interp_s4 && (left_found || right_s4.found);
  assign fail_s4 = bad_s4 && view_interp_s4 && !left_found && !right_s4.found;

  always_comb begin
    out_sample_s4 = sample_s4;
    if (replace_s4) begin
      out_sample_s4.flags.interp = 1'b1;
      if (left_found && right_s4.found) begin
        out_sample_s4.value = average_s4;
      end else if (left_found) begin
        out_sample_s4.value = left_value;
      end else begin
        out_sample_s4.value = right_s4.value;
      end
    end
    if (fail_s4) begin
      out_sample_s4.flags.interp_fail = 1'b1;
    end
  end

  assign out_data_s4 = sample_beat_s4 ? out_sample_s4 : beat_s4.data;

  // Drive outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s5   <= 1'b0;
      interp_fail_s5 <= 1'b0;
    end else begin
      out_valid_s5   <= valid_s4;
      interp_fail_s5 <= valid_s4 && fail_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      kind_s5 <= beat_s4.kind;
      chan_s5 <= beat_s4.chan;
      data_s5 <= out_data_s4;
    end
  end

  assign badchan_egress_valid = out_valid_s5;
  assign badchan_egress_beat  = '{kind: kind_s5, chan: chan_s5, data: data_s5};

  always_comb begin
    badchan_ctrl_events = '0;
    badchan_ctrl_events.interp_fail = interp_fail_s5;
  end

endmodule
