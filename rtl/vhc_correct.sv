// Correction datapath

module vhc_correct
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1,
    parameter int unsigned NUM_CONV = 512
) (
    input logic clk,
    input logic rst_n,

    // Only the gain clamp is read here
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t ctrl_correct_cfg,
    // verilator lint_on UNUSEDSIGNAL

    input  logic  ingest_correct_valid,
    input  beat_t ingest_correct_beat,
    output logic  correct_ingest_ready,

    output tbl_rd_req_t correct_table_req,
    input  tbl_rd_rsp_t table_correct_rsp,

    output logic      correct_egress_valid,
    output out_beat_t correct_egress_beat,
    input  logic      egress_correct_credit,

    output tap_t    correct_engine_tap,
    output events_t correct_ctrl_events
);

  // Stages: s0 holds the accepted beat and drives the table request, the response
  // arrives at s4, s5 picks the slice entry and flags, s6 subtracts, s7 to s9 form
  // the slice gain product, s9 rounds it, s10 to s12 form the channel gain product,
  // s12 rounds and saturates and s13 drives the outputs.
  localparam int unsigned RSP_STAGE = TBL_RD_LAT;
  localparam int unsigned SELECT_STAGE = 5;
  localparam int unsigned SUB_STAGE = 6;
  localparam int unsigned MUL1_STAGE = 7;
  localparam int unsigned MUL2_STAGE = 10;
  localparam int unsigned ROUND2_STAGE = 12;
  localparam int unsigned LAST_STAGE = 13;

  localparam int unsigned CREDIT_W = $clog2(EGRESS_FIFO_DEPTH + 1);
  localparam int unsigned X16_W = CODE_W + OFS_FRAC;
  localparam int unsigned PRODUCT1_W = DIFF_W + SGAIN_W;
  localparam int unsigned PRODUCT2_W = SCALED_W + GAIN_W;
  localparam int unsigned SCALED_SHIFT = SGAIN_FRAC - 2;
  localparam int unsigned FULL_SHIFT = GAIN_FRAC + SCALED_FRAC;
  localparam int unsigned FULL_W = PRODUCT2_W - FULL_SHIFT;

  // Split each gain into three 8-bit slices, which keeps the partial product stage of a
  // 30-bit by 24-bit multiply close to a 16x16 multiply
  localparam int unsigned MUL_PARTS = 3;

  // View context carried with every beat after the slice select stage
  typedef struct packed {
    beat_kind_e        kind;
    logic [CHAN_W-1:0] chan;
    logic              set;
    logic [VIEW_W-1:0] view;
    smp_flags_t        flags;
    logic              gain_clamp;
    logic [31:0]       word;
  } context_t;

  logic                                       ingest_accept;
  logic         [               CREDIT_W-1:0] credit_count;
  logic         [               CREDIT_W-1:0] credit_count_next;
  logic         [             LAST_STAGE-1:0] stage_valid;

  // Only some fields of the received words are read
  // verilator lint_off UNUSEDSIGNAL
  hdr_word_t                                  ingest_header;
  hdr_word_t                                  header_s4;
  int_smp_t                                   sample_s5;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       ingest_set;
  logic                                       view_set;
  tbl_rd_req_t                                request_next;

  beat_t                                      beat_delay         [            RSP_STAGE+1];
  beat_t                                      beat_s4;
  logic                                       header_valid_s4;
  logic                                       first_sample_s4;
  view_tables_t                               view_tables;
  logic         [                 VIEW_W-1:0] view_number;
  slice_word_t                                slice_word;

  beat_t                                      beat_s5;
  logic         [                  OFS_W-1:0] offset_s5;
  flat_entry_t                                flat_s5;
  slice_entry_t                               slice_entry_s5;
  logic                                       sample_beat_s5;
  logic                                       tables_valid_s5;
  logic                                       gain_outside_s5;
  trl_status_t                                trailer_s5;
  context_t                                   context_s5;

  context_t                                   context_pipe       [ SUB_STAGE:ROUND2_STAGE];
  logic         [                 CODE_W-1:0] code_s6;
  logic         [                  OFS_W-1:0] offset_s6;
  logic signed  [                 SOFS_W-1:0] slice_offset_s6;
  logic         [                SGAIN_W-1:0] slice_gain_s6;
  logic         [                SGAIN_W-1:0] slice_gain_s7;
  logic         [                  X16_W-1:0] x16_s6;
  logic signed  [                 DIFF_W-1:0] x_sofs_s6;
  logic signed  [                 DIFF_W-1:0] diff_s6;

  logic         [                 GAIN_W-1:0] gain_pipe          [   SUB_STAGE:MUL2_STAGE];
  logic signed  [                 DIFF_W-1:0] x_sofs_pipe        [MUL1_STAGE:ROUND2_STAGE];
  logic signed  [                 SOFS_W-1:0] slice_offset_pipe  [MUL1_STAGE:ROUND2_STAGE];
  logic signed  [                 DIFF_W-1:0] diff_pipe          [MUL1_STAGE:ROUND2_STAGE];
  logic signed  [               SCALED_W-1:0] scaled_pipe        [MUL2_STAGE:ROUND2_STAGE];

  logic                                       product1_valid_s9;
  logic         [             PRODUCT1_W-1:0] product1_s9;
  logic signed  [PRODUCT1_W-SCALED_SHIFT-1:0] product1_floor_s9;
  logic signed  [               SCALED_W-1:0] scaled_s9;
  logic                                       product2_valid_s12;
  logic         [             PRODUCT2_W-1:0] product2_s12;
  logic signed  [                 FULL_W-1:0] product2_floor_s12;
  logic signed  [                 FULL_W-1:0] full_s12;
  logic                                       clip_high_s12;
  logic                                       clip_low_s12;
  logic signed  [                  OUT_W-1:0] value_s12;
  context_t                                   context_s12;
  logic                                       sample_beat_s12;
  smp_flags_t                                 flags_s12;
  out_smp_t                                   out_sample_s12;

  logic                                       out_valid_s13;
  beat_kind_e                                 kind_s13;
  logic         [                 CHAN_W-1:0] chan_s13;
  logic         [                       31:0] data_s13;
  logic                                       set_s13;
  logic         [                 VIEW_W-1:0] view_s13;
  smp_flags_t                                 flags_s13;
  logic signed  [                 DIFF_W-1:0] x_sofs_s13;
  logic signed  [                 SOFS_W-1:0] slice_offset_s13;
  logic signed  [                 DIFF_W-1:0] diff_s13;
  logic signed  [               SCALED_W-1:0] scaled_s13;
  logic signed  [                  OUT_W-1:0] value_s13;
  logic         [                       31:0] status_s13;
  logic                                       gain_clamp_s13;

  if (NUM_SETS < 1 || NUM_SETS > MAX_SETS) begin : g_sets_check
    $error("vhc_correct: NUM_SETS must be 1 or 2");
  end

  if (NUM_CONV < 2 || NUM_CONV > MAX_CONV || NUM_CONV % 2 != 0) begin : g_conv_check
    $error("vhc_correct: NUM_CONV must be even, 2 to 512");
  end

  // Stage names below assume the response lands at s4
  if (TBL_RD_LAT != 4) begin : g_latency_check
    $error("vhc_correct: the stage plan assumes TBL_RD_LAT of 4");
  end

  // Count credits for the output FIFO
  assign ingest_accept = ingest_correct_valid && correct_ingest_ready;

  always_comb begin
    credit_count_next = credit_count;
    if (ingest_accept && !egress_correct_credit) begin
      credit_count_next = credit_count - 1'b1;
    end else if (!ingest_accept && egress_correct_credit) begin
      credit_count_next = credit_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count <= CREDIT_W'(EGRESS_FIFO_DEPTH);
    end else if (ingest_accept != egress_correct_credit) begin
      credit_count <= credit_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correct_ingest_ready <= 1'b0;
    end else begin
      correct_ingest_ready <= credit_count_next != '0;
    end
  end

  // Advance stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LAST_STAGE-2:0], ingest_accept};
    end
  end

  // Latch view set at header
  assign ingest_header = hdr_word_t'(ingest_correct_beat.data);
  assign ingest_set    = (NUM_SETS == 2) ? ingest_header.kv : 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_set <= 1'b0;
    end else if (ingest_accept && ingest_correct_beat.kind == BEAT_HEADER) begin
      view_set <= ingest_set;
    end
  end

  // Build table request
  always_comb begin
    request_next = '0;
    if (ingest_accept) begin
      request_next.chan = ingest_correct_beat.chan;
      request_next.set  = view_set;
      case (ingest_correct_beat.kind)
        BEAT_SAMPLE: begin
          request_next.sample = 1'b1;
          request_next.slice  = ingest_correct_beat.chan[LOCAL_W-1:0] == '0;
        end
        BEAT_HEADER: begin
          request_next.header = 1'b1;
          request_next.set    = ingest_set;
        end
        BEAT_TRAILER: begin
          request_next.trailer = 1'b1;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correct_table_req <= '0;
    end else begin
      correct_table_req <= request_next;
    end
  end

  // Carry beats to the response
  always_ff @(posedge clk) begin
    if (ingest_accept) begin
      beat_delay[0] <= ingest_correct_beat;
    end
  end

  for (genvar stage = 1; stage <= RSP_STAGE; stage++) begin : g_delay
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        beat_delay[stage] <= beat_delay[stage-1];
      end
    end
  end

  assign beat_s4 = beat_delay[RSP_STAGE];

  // Latch view tables at header
  // The header writes the view context as it leaves s4, so every beat at s5 reads the context of
  // its own view, including a trailer that meets the next header one stage behind it.
  assign header_s4 = hdr_word_t'(beat_s4.data);
  assign header_valid_s4 = stage_valid[RSP_STAGE] && beat_s4.kind == BEAT_HEADER;
  assign first_sample_s4 = stage_valid[RSP_STAGE]
      && beat_s4.kind == BEAT_SAMPLE
      && beat_s4.chan[LOCAL_W-1:0] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_tables <= '0;
      view_number <= '0;
    end else if (header_valid_s4) begin
      view_tables <= table_correct_rsp.tables;
      view_number <= header_s4.view;
    end
  end

  // Hold slice word for the converter
  always_ff @(posedge clk) begin
    if (first_sample_s4) begin
      slice_word <= table_correct_rsp.slice;
    end
  end

  // Register channel entries
  always_ff @(posedge clk) begin
    if (stage_valid[RSP_STAGE]) begin
      beat_s5   <= beat_s4;
      offset_s5 <= table_correct_rsp.offset;
      flat_s5   <= table_correct_rsp.flat;
    end
  end

  // Select slice entry
  assign sample_s5 = int_smp_t'(beat_s5.data);
  assign slice_entry_s5 = slice_word[sample_s5.slice];
  assign sample_beat_s5 = beat_s5.kind == BEAT_SAMPLE;

  // Classify gain and table state
  assign tables_valid_s5 = view_tables.dark_valid && view_tables.flat_valid
      && view_tables.slice_valid;
  assign gain_outside_s5 = (flat_s5.gain < ctrl_correct_cfg.gain_min)
      || (flat_s5.gain > ctrl_correct_cfg.gain_max);

  // Fill trailer from view tables
  always_comb begin
    trailer_s5             = trl_status_t'(beat_s5.data);
    trailer_s5.reserved    = '0;
    trailer_s5.set         = view_tables.set;
    trailer_s5.dark_bank   = view_tables.dark_bank;
    trailer_s5.flat_bank   = view_tables.flat_bank;
    trailer_s5.slice_bank  = view_tables.slice_bank;
    trailer_s5.dark_valid  = view_tables.dark_valid;
    trailer_s5.flat_valid  = view_tables.flat_valid;
    trailer_s5.slice_valid = view_tables.slice_valid;
  end

  // Build beat context
  always_comb begin
    context_s5      = '0;
    context_s5.kind = beat_s5.kind;
    context_s5.chan = beat_s5.chan;
    context_s5.set  = view_tables.set;
    context_s5.view = view_number;
    context_s5.word = beat_s5.data;
    if (sample_beat_s5) begin
      context_s5.flags.sat_in = beat_s5.flags.sat_in;
      context_s5.flags.stuck = beat_s5.flags.stuck;
      context_s5.flags.tag_err = beat_s5.flags.tag_err;
      context_s5.flags.uncal = !tables_valid_s5;
      context_s5.flags.bad = view_tables.flat_valid && (flat_s5.bad || gain_outside_s5);
      context_s5.gain_clamp = view_tables.flat_valid && !flat_s5.bad && gain_outside_s5;
    end
    if (beat_s5.kind == BEAT_TRAILER) begin
      context_s5.word = trailer_s5;
    end
  end

  // Carry context
  always_ff @(posedge clk) begin
    if (stage_valid[SELECT_STAGE]) begin
      context_pipe[SUB_STAGE] <= context_s5;
      code_s6                 <= sample_s5.code;
      offset_s6               <= offset_s5;
      slice_offset_s6         <= slice_entry_s5.offset;
      slice_gain_s6           <= slice_entry_s5.gain;
      gain_pipe[SUB_STAGE]    <= flat_s5.gain;
    end
  end

  for (genvar stage = SUB_STAGE + 1; stage <= ROUND2_STAGE; stage++) begin : g_context
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        context_pipe[stage] <= context_pipe[stage-1];
      end
    end
  end

  for (genvar stage = SUB_STAGE + 1; stage <= MUL2_STAGE; stage++) begin : g_gain
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        gain_pipe[stage] <= gain_pipe[stage-1];
      end
    end
  end

  // Subtract channel and slice offsets
  assign x16_s6 = {code_s6, OFS_FRAC'(0)};
  assign x_sofs_s6 = $signed(DIFF_W'(x16_s6)) - DIFF_W'(slice_offset_s6);
  assign diff_s6 = x_sofs_s6 - $signed(DIFF_W'(offset_s6));

  always_ff @(posedge clk) begin
    if (stage_valid[SUB_STAGE]) begin
      x_sofs_pipe[MUL1_STAGE]       <= x_sofs_s6;
      slice_offset_pipe[MUL1_STAGE] <= slice_offset_s6;
      diff_pipe[MUL1_STAGE]         <= diff_s6;
      slice_gain_s7                 <= slice_gain_s6;
    end
  end

  for (genvar stage = MUL1_STAGE + 1; stage <= ROUND2_STAGE; stage++) begin : g_diff
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        x_sofs_pipe[stage] <= x_sofs_pipe[stage-1];
        slice_offset_pipe[stage] <= slice_offset_pipe[stage-1];
        diff_pipe[stage] <= diff_pipe[stage-1];
      end
    end
  end

  // Multiply by slice gain
  vhc_mul2 #(
      .A_W     (DIFF_W),
      .B_W     (SGAIN_W),
      .A_SIGNED(1'b1),
      .PARTS   (MUL_PARTS)
  ) u_slice_gain_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid[MUL1_STAGE]),
      .a        (diff_pipe[MUL1_STAGE]),
      .b        (slice_gain_s7),
      .out_valid(product1_valid_s9),
      .product  (product1_s9)
  );

  // Round slice gain product
  assign product1_floor_s9 = product1_s9[PRODUCT1_W-1:SCALED_SHIFT];
  assign scaled_s9 = SCALED_W'(product1_floor_s9) + SCALED_W'(product1_s9[SCALED_SHIFT-1]);

  always_ff @(posedge clk) begin
    if (product1_valid_s9) begin
      scaled_pipe[MUL2_STAGE] <= scaled_s9;
    end
  end

  for (genvar stage = MUL2_STAGE + 1; stage <= ROUND2_STAGE; stage++) begin : g_scaled
    always_ff @(posedge clk) begin
      if (stage_valid[stage-1]) begin
        scaled_pipe[stage] <= scaled_pipe[stage-1];
      end
    end
  end

  // Multiply by channel gain
  vhc_mul2 #(
      .A_W     (SCALED_W),
      .B_W     (GAIN_W),
      .A_SIGNED(1'b1),
      .PARTS   (MUL_PARTS)
  ) u_chan_gain_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid[MUL2_STAGE]),
      .a        (scaled_pipe[MUL2_STAGE]),
      .b        (gain_pipe[MUL2_STAGE]),
      .out_valid(product2_valid_s12),
      .product  (product2_s12)
  );

  // Round and saturate
  assign product2_floor_s12 = product2_s12[PRODUCT2_W-1:FULL_SHIFT];
  assign full_s12 = product2_floor_s12 + FULL_W'(product2_s12[FULL_SHIFT-1]);
  assign clip_high_s12 = !full_s12[FULL_W-1] && (|full_s12[FULL_W-2:OUT_W-1]);
  assign clip_low_s12 = full_s12[FULL_W-1] && !(&full_s12[FULL_W-2:OUT_W-1]);

  always_comb begin
    value_s12 = full_s12[OUT_W-1:0];
    if (clip_high_s12) begin
      value_s12 = {1'b0, {(OUT_W - 1) {1'b1}}};
    end else if (clip_low_s12) begin
      value_s12 = {1'b1, {(OUT_W - 1) {1'b0}}};
    end
  end

  // Assemble output word
  assign context_s12 = context_pipe[ROUND2_STAGE];
  assign sample_beat_s12 = context_s12.kind == BEAT_SAMPLE;

  always_comb begin
    flags_s12 = context_s12.flags;
    flags_s12.sat_out = sample_beat_s12 && (clip_high_s12 || clip_low_s12);
    out_sample_s12.flags = flags_s12;
    out_sample_s12.value = value_s12;
  end

  always_ff @(posedge clk) begin
    if (product2_valid_s12) begin
      kind_s13   <= context_s12.kind;
      chan_s13   <= context_s12.chan;
      data_s13   <= sample_beat_s12 ? 32'(out_sample_s12) : context_s12.word;
      set_s13    <= context_s12.set;
      view_s13   <= context_s12.view;
      flags_s13  <= flags_s12;
      x_sofs_s13 <= sample_beat_s12 ? x_sofs_pipe[ROUND2_STAGE] : '0;
      slice_offset_s13 <= sample_beat_s12 ? slice_offset_pipe[ROUND2_STAGE] : '0;
      diff_s13   <= sample_beat_s12 ? diff_pipe[ROUND2_STAGE] : '0;
      scaled_s13 <= sample_beat_s12 ? scaled_pipe[ROUND2_STAGE] : '0;
      value_s13  <= sample_beat_s12 ? value_s12 : '0;
      status_s13 <= (context_s12.kind == BEAT_TRAILER) ? context_s12.word : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s13  <= 1'b0;
      gain_clamp_s13 <= 1'b0;
    end else begin
      out_valid_s13  <= stage_valid[ROUND2_STAGE];
      gain_clamp_s13 <= stage_valid[ROUND2_STAGE] && context_s12.gain_clamp;
    end
  end

  // Drive outputs
  assign correct_egress_valid = out_valid_s13;
  assign correct_egress_beat = '{kind: kind_s13, chan: chan_s13, data: data_s13};

  assign correct_engine_tap = '{
          valid: out_valid_s13,
          kind: kind_s13,
          chan: chan_s13,
          set: set_s13,
          view: view_s13,
          flags: flags_s13,
          x_sofs: x_sofs_s13,
          slice_offset: slice_offset_s13,
          diff: diff_s13,
          scaled: scaled_s13,
          value: value_s13,
          status: status_s13
      };

  always_comb begin
    correct_ctrl_events = '0;
    correct_ctrl_events.gain_clamp = gain_clamp_s13;
  end

endmodule
