// Background slice tracker

module vhc_tracker
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1,
    parameter int unsigned NUM_CONV = 512
) (
    input logic clk,
    input logic rst_n,

    // Each unit reads only its own fields of the configuration and of the datapath signals
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t     ctrl_tracker_cfg,
    input tap_t     correct_tracker_tap,
    input tbl_vec_t table_tracker_pending,
    // verilator lint_on UNUSEDSIGNAL

    // Capture ownership
    input logic        capture_tracker_own,
    input chan_table_e capture_tracker_own_table,

    // Slice table reads and writes
    output logic                       tracker_table_rd_valid,
    output logic        [  CONV_W-1:0] tracker_table_rd_conv,
    input  logic                       table_tracker_rd_ready,
    // The response valid is checked by the bound checker only, the latency is fixed
    // verilator lint_off UNUSEDSIGNAL
    input  logic                       table_tracker_rd_rsp_valid,
    // verilator lint_on UNUSEDSIGNAL
    input  slice_word_t [NUM_SETS-1:0] table_tracker_rd_rsp_word,
    output logic                       tracker_table_wr_valid,
    output logic        [  CONV_W-1:0] tracker_table_wr_conv,
    output slice_word_t [NUM_SETS-1:0] tracker_table_wr_word,
    output logic                       tracker_table_done,
    input  logic        [NUM_CONV-1:0] table_tracker_mask,

    // Status and events
    output logic    tracker_ctrl_walking,
    output logic    tracker_ctrl_swap_pending,
    output events_t tracker_ctrl_events
);

  localparam int unsigned CONV_ADDR_W = $clog2(NUM_CONV);
  localparam int unsigned BUFFERS = 2;
  localparam int unsigned INTERVAL_W = 8;
  localparam logic [CONV_W-1:0] LAST_CONV = CONV_W'(NUM_CONV - 1);

  // Staged readings of one converter
  typedef struct packed {
    logic                     flagged;
    logic signed [DIFF_W-1:0] shield_a;
    logic signed [DIFF_W-1:0] shield_b;
    logic signed [OUT_W-1:0]  inject;
  } stage_entry_t;

  localparam int unsigned STAGE_W = $bits(stage_entry_t);

  // Tap stage
  logic                           tap_sample;
  logic         [    LOCAL_W-1:0] tap_local;
  // verilator lint_off UNUSEDSIGNAL
  trl_status_t                    tap_status;
  // verilator lint_on UNUSEDSIGNAL
  logic                           header_p1;
  logic                           trailer_p1;
  logic                           shield_a_p1;
  logic                           shield_b_p1;
  logic                           inject_p1;
  logic         [CONV_ADDR_W-1:0] conv_p1;
  logic                           flagged_p1;
  logic signed  [     DIFF_W-1:0] diff_p1;
  logic signed  [     SOFS_W-1:0] offset_p1;
  logic signed  [      OUT_W-1:0] value_p1;
  logic                           unusable_p1;
  logic         [    SLICE_W-1:0] header_slice_p1;
  logic                           header_set_p1;
  logic signed  [     DIFF_W-1:0] reading_p1;

  // Staging
  logic                           view_track;
  logic         [    SLICE_W-1:0] view_slice;
  logic                           view_set;
  logic signed  [     DIFF_W-1:0] shield_a_hold;
  logic signed  [     DIFF_W-1:0] shield_b_hold;
  logic                           flagged_hold;
  logic                           stage_write_valid;
  logic         [CONV_ADDR_W-1:0] stage_write_conv;
  stage_entry_t                   stage_write_entry;
  logic                           stage_buffer;
  logic         [    BUFFERS-1:0] stage_ram_read;
  logic         [    BUFFERS-1:0] stage_ram_write;
  logic         [    BUFFERS-1:0] stage_ram_ce;
  logic         [CONV_ADDR_W-1:0] stage_ram_addr    [BUFFERS];
  logic         [    STAGE_W-1:0] stage_ram_rdata   [BUFFERS];

  // View decision
  logic                           dark_armed;
  logic                           view_considered;
  logic                           tracker_busy;
  logic                           view_admit;
  logic                           walk_start;
  logic                           frozen_q;
  logic         [ INTERVAL_W-1:0] interval_count;
  logic         [ INTERVAL_W-1:0] interval_reload;

  // Walk
  logic                           walk_abort;
  logic                           walking;
  logic                           issue_active;
  logic         [     CONV_W-1:0] issue_conv;
  logic                           grant;
  logic                           grant_g1;
  logic                           grant_g2;
  logic         [     CONV_W-1:0] conv_g1;
  logic         [     CONV_W-1:0] conv_g2;
  logic                           enabled_g1;
  logic                           enabled_g2;
  stage_entry_t                   entry_g2;
  logic                           walk_buffer;
  logic                           walk_set;
  logic         [    SLICE_W-1:0] walk_slice;
  cfg_t                           walk_cfg;
  logic                           update_wr_valid;
  logic         [     CONV_W-1:0] update_wr_conv;
  slice_word_t  [   NUM_SETS-1:0] update_wr_word;
  logic                           update_skip;
  logic                           last_write;
  logic                           done_q;
  logic                           swap_wait;

  // Classify tap beats
  assign tap_sample = correct_tracker_tap.valid && correct_tracker_tap.kind == BEAT_SAMPLE;
  assign tap_local  = correct_tracker_tap.chan[LOCAL_W-1:0];
  assign tap_status = trl_status_t'(correct_tracker_tap.status);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_p1   <= 1'b0;
      trailer_p1  <= 1'b0;
      shield_a_p1 <= 1'b0;
      shield_b_p1 <= 1'b0;
      inject_p1   <= 1'b0;
    end else begin
      header_p1   <= correct_tracker_tap.valid && correct_tracker_tap.kind == BEAT_HEADER;
      trailer_p1  <= correct_tracker_tap.valid && correct_tracker_tap.kind == BEAT_TRAILER;
      shield_a_p1 <= tap_sample && tap_local == LOCAL_W'(REF_SHIELD_A);
      shield_b_p1 <= tap_sample && tap_local == LOCAL_W'(REF_SHIELD_B);
      inject_p1   <= tap_sample && tap_local == LOCAL_W'(REF_INJECT);
    end
  end

  always_ff @(posedge clk) begin
    if (correct_tracker_tap.valid) begin
      conv_p1 <= correct_tracker_tap.chan[LOCAL_W+:CONV_ADDR_W];
      flagged_p1 <= correct_tracker_tap.flags.sat_in || correct_tracker_tap.flags.stuck
          || correct_tracker_tap.flags.tag_err;
      diff_p1 <= correct_tracker_tap.diff;
      offset_p1 <= correct_tracker_tap.slice_offset;
      value_p1 <= correct_tracker_tap.value;
      unusable_p1 <= tap_status.crc_err || tap_status.short_view || tap_status.long_view
          || tap_status.no_trailer;
      header_slice_p1 <= correct_tracker_tap.view[SLICE_W-1:0];
      header_set_p1 <= (NUM_SETS > 1) ? correct_tracker_tap.set : 1'b0;
    end
  end

  // Restore the shielded reading without its slice offset
  assign reading_p1 = diff_p1 + DIFF_W'(offset_p1);

  // Open a view at its header
  // A view counts for the tracker only when tracking stays enabled from its header to its
  // trailer, so a walk never sees a half-staged view.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_track <= 1'b0;
    end else if (!ctrl_tracker_cfg.track_enable) begin
      view_track <= 1'b0;
    end else if (header_p1) begin
      view_track <= 1'b1;
    end else if (trailer_p1) begin
      view_track <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (header_p1) begin
      view_slice <= header_slice_p1;
      view_set   <= header_set_p1;
    end
  end

  // Collect the readings of a converter
  always_ff @(posedge clk) begin
    if (shield_a_p1) begin
      shield_a_hold <= reading_p1;
      flagged_hold  <= flagged_p1;
    end else if (shield_b_p1) begin
      shield_b_hold <= reading_p1;
      flagged_hold  <= flagged_hold || flagged_p1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_write_valid <= 1'b0;
    end else begin
      stage_write_valid <= inject_p1 && view_track;
    end
  end

  always_ff @(posedge clk) begin
    if (inject_p1) begin
      stage_write_conv <= conv_p1;
      stage_write_entry <= '{
          flagged: flagged_hold || flagged_p1,
          shield_a: shield_a_hold,
          shield_b: shield_b_hold,
          inject: value_p1
      };
    end
  end

  // Decide the view at its trailer
  assign dark_armed = capture_tracker_own && capture_tracker_own_table == TBL_DARK;
  assign view_considered = trailer_p1 && view_track && ctrl_tracker_cfg.track_enable;
  assign tracker_busy = walking || done_q || swap_wait || table_tracker_pending[TBL_BIT_SLICE];
  assign view_admit = view_considered && !unusable_p1 && !dark_armed && !tracker_busy;
  assign walk_start = view_admit && interval_count == '0;

  assign interval_reload = (ctrl_tracker_cfg.trk_interval == '0) ?
      '0 : ctrl_tracker_cfg.trk_interval - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_count <= '0;
    end else if (!ctrl_tracker_cfg.track_enable) begin
      interval_count <= '0;
    end else if (walk_start) begin
      interval_count <= interval_reload;
    end else if (view_admit) begin
      interval_count <= interval_count - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q <= 1'b0;
    end else begin
      frozen_q <= view_considered && !view_admit;
    end
  end

  // Swap staging buffers at each walk start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_buffer <= 1'b0;
      walk_buffer  <= 1'b1;
    end else if (walk_start) begin
      stage_buffer <= !stage_buffer;
      walk_buffer  <= stage_buffer;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      walk_set   <= view_set;
      walk_slice <= view_slice;
      walk_cfg   <= ctrl_tracker_cfg;
    end
  end

  // Issue slice reads, one converter per granted cycle
  assign walk_abort = !ctrl_tracker_cfg.track_enable;
  assign grant = tracker_table_rd_valid && table_tracker_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_conv   <= '0;
    end else if (walk_abort) begin
      issue_active <= 1'b0;
    end else if (walk_start) begin
      issue_active <= 1'b1;
      issue_conv   <= '0;
    end else if (grant) begin
      issue_conv <= issue_conv + 1'b1;
      if (issue_conv == LAST_CONV) begin
        issue_active <= 1'b0;
      end
    end
  end

  assign tracker_table_rd_valid = issue_active && ctrl_tracker_cfg.track_enable;
  assign tracker_table_rd_conv  = issue_conv;

  // Follow grants to the staging read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_g1 <= 1'b0;
      grant_g2 <= 1'b0;
    end else if (walk_abort) begin
      grant_g1 <= 1'b0;
      grant_g2 <= 1'b0;
    end else begin
      grant_g1 <= grant;
      grant_g2 <= grant_g1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      conv_g1    <= issue_conv;
      enabled_g1 <= table_tracker_mask[issue_conv[CONV_ADDR_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (grant_g1) begin
      conv_g2    <= conv_g1;
      enabled_g2 <= enabled_g1;
    end
  end

  // Staging memory, one view per buffer
  // The walk reads the staging buffer in every issue cycle, granted or not, so its data lines
  // up with the slice word of each grant. It never reads the buffer being staged.
  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_stage
    assign stage_ram_write[buffer] = stage_write_valid && (stage_buffer == 1'(buffer));
    assign stage_ram_read[buffer] = issue_active && (walk_buffer == 1'(buffer));
    assign stage_ram_ce[buffer] = stage_ram_write[buffer] || stage_ram_read[buffer];
    assign stage_ram_addr[buffer] = stage_ram_write[buffer] ?
        stage_write_conv : issue_conv[CONV_ADDR_W-1:0];

    vhc_ram_sp #(
        .DEPTH(NUM_CONV),
        .WIDTH(STAGE_W)
    ) u_stage_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (stage_ram_ce[buffer]),
        .we   (stage_ram_write[buffer]),
        .addr (stage_ram_addr[buffer]),
        .wdata(stage_write_entry),
        .rdata(stage_ram_rdata[buffer])
    );
  end

  assign entry_g2 = stage_entry_t'(stage_ram_rdata[walk_buffer]);

  // Update pipeline
  vhc_tracker_update #(
      .NUM_SETS(NUM_SETS)
  ) u_update (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .tracker_update_flush       (walk_abort),
      .tracker_update_cfg         (walk_cfg),
      .tracker_update_set         (walk_set),
      .tracker_update_slice_a     (walk_slice + SLICE_W'(REF_SHIELD_A)),
      .tracker_update_slice_b     (walk_slice + SLICE_W'(REF_SHIELD_B)),
      .tracker_update_slice_inject(walk_slice + SLICE_W'(REF_INJECT)),
      .tracker_update_valid       (grant_g2),
      .tracker_update_conv        (conv_g2),
      .tracker_update_enabled     (enabled_g2),
      .tracker_update_flagged     (entry_g2.flagged),
      .tracker_update_shield_a    (entry_g2.shield_a),
      .tracker_update_shield_b    (entry_g2.shield_b),
      .tracker_update_inject      (entry_g2.inject),
      .table_update_word          (table_tracker_rd_rsp_word),
      .update_table_wr_valid      (update_wr_valid),
      .update_table_wr_conv       (update_wr_conv),
      .update_table_wr_word       (update_wr_word),
      .update_tracker_skip        (update_skip)
  );

  assign tracker_table_wr_valid = update_wr_valid && ctrl_tracker_cfg.track_enable;
  assign tracker_table_wr_conv = update_wr_conv;
  assign tracker_table_wr_word = update_wr_word;

  // End the walk after its last write
  // The done pulse trails the last write by a cycle, because the swap it requests can be taken
  // in the cycle after it and a write in that cycle would be dropped.
  assign last_write = tracker_table_wr_valid && update_wr_conv == LAST_CONV;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= last_write;
      if (walk_abort || last_write) begin
        walking <= 1'b0;
      end else if (walk_start) begin
        walking <= 1'b1;
      end
    end
  end

  assign tracker_table_done = done_q && ctrl_tracker_cfg.track_enable;

  // Wait for the requested swap to be taken
  // The table manager shows the request as pending from the cycle after the done pulse.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_wait <= 1'b0;
    end else if (tracker_table_done) begin
      swap_wait <= 1'b1;
    end else if (!table_tracker_pending[TBL_BIT_SLICE]) begin
      swap_wait <= 1'b0;
    end
  end

  // Drive status and events
  assign tracker_ctrl_walking = walking;
  assign tracker_ctrl_swap_pending = swap_wait || tracker_table_done;

  always_comb begin
    tracker_ctrl_events = '0;
    tracker_ctrl_events.trk_frozen = frozen_q;
    tracker_ctrl_events.trk_skip_conv = tracker_table_wr_valid && update_skip;
    tracker_ctrl_events.trk_swap = tracker_table_done;
  end

endmodule
