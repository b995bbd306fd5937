// Compressor predictor checker

module vhc_pc_predict_chk
  import vhc_pc_pkg::*;
#(
    parameter  int unsigned MAX_ROW_LEN = 256,
    localparam int unsigned ADDR_W      = $clog2(MAX_ROW_LEN)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            frame_predict_valid,
    input pc_frame_item_t                  frame_predict_item,
    input logic                            predict_select_valid,
    input pc_resid_item_t                  predict_select_item,
    input logic                            row_read,
    input logic           [    ADDR_W-1:0] row_read_addr,
    input logic                            row_write,
    input logic           [    ADDR_W-1:0] row_write_addr,
    input logic           [PC_VALUE_W-1:0] row_write_data,
    input logic           [           1:0] select_s2,
    input logic                            is_sample_s2
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned SINCE_RESET_W = $clog2(LATENCY + 1);
  localparam int unsigned VIEW_DEPTH = 2 ** PC_COUNT_FIELD_W;

  typedef enum logic [1:0] {
    PREDICT_ZERO  = 2'd0,
    PREDICT_WEST  = 2'd1,
    PREDICT_NORTH = 2'd2,
    PREDICT_EDGE  = 2'd3
  } predict_select_e;

  logic                                  input_header;
  logic                                  input_sample;
  logic           [     MAX_ROW_LEN-1:0] written;
  logic           [   SINCE_RESET_W-1:0] since_reset;
  logic                                  pipeline_full;
  pc_frame_item_t                        delayed        [   LATENCY];
  // The position fields of the item are checked through its residual
  // verilator lint_off UNUSEDSIGNAL
  pc_frame_item_t                        entered;
  // verilator lint_on UNUSEDSIGNAL

  // Own copy of the view's values for W, N and NW
  logic           [      PC_VALUE_W-1:0] view_values    [VIEW_DEPTH];
  logic           [PC_COUNT_FIELD_W-1:0] view_index;
  logic           [PC_COUNT_FIELD_W-1:0] view_row_len;
  logic           [    PC_ROW_LEN_W-1:0] view_column;
  logic                                  view_first_row;
  logic signed    [      PC_VALUE_W-1:0] value;
  logic signed    [      PC_VALUE_W-1:0] west;
  logic signed    [      PC_VALUE_W-1:0] north;
  logic signed    [      PC_VALUE_W-1:0] north_west;
  logic signed    [      PC_VALUE_W-1:0] prediction;
  logic           [      PC_VALUE_W-1:0] residual;
  logic           [      PC_VALUE_W-1:0] mapped;
  logic           [      PC_VALUE_W-1:0] mapped_delayed [   LATENCY];

  // Arm after the first reset
  // Simulation starts from random state, possibly with a clock edge at time zero, so nothing is
  // checked before rst_n has been seen low.
  logic                                  reset_armed;
  logic                                  reset_seen;
  logic                                  checks_off;

  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off   = !rst_n || !reset_seen;

  assign input_header = frame_predict_valid && frame_predict_item.kind == PC_KIND_HEADER;
  assign input_sample = frame_predict_valid && frame_predict_item.kind == PC_KIND_SAMPLE;

  // Count cycles since reset until the pipeline holds only items entered after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (!pipeline_full) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  assign pipeline_full = since_reset == SINCE_RESET_W'(LATENCY);

  // Delay the input items to meet their outputs
  always_ff @(posedge clk) begin
    delayed[0] <= frame_predict_item;
    for (int stage = 1; stage < LATENCY; stage++) begin
      delayed[stage] <= delayed[stage-1];
    end
  end

  assign entered = delayed[LATENCY-1];

  // Keep every value of the view by its index, and the position of the next sample
  always_ff @(posedge clk) begin
    if (input_sample) begin
      view_values[view_index] <= frame_predict_item.word[PC_VALUE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_index <= '0;
      view_row_len <= '0;
      view_column <= '0;
      view_first_row <= 1'b1;
    end else if (input_header) begin
      view_index <= '0;
      view_row_len <= PC_COUNT_FIELD_W'(frame_predict_item.row_len);
      view_column <= '0;
      view_first_row <= 1'b1;
    end else if (input_sample) begin
      view_index <= view_index + 1'b1;
      if (PC_COUNT_FIELD_W'(view_column) + 1'b1 == view_row_len) begin
        view_column <= '0;
        view_first_row <= 1'b0;
      end else begin
        view_column <= view_column + 1'b1;
      end
    end
  end

  // Predict from the stored neighbours as the specification states
  assign value = frame_predict_item.word[PC_VALUE_W-1:0];
  assign west = view_values[view_index-1'b1];
  assign north = view_values[view_index-view_row_len];
  assign north_west = view_values[view_index-view_row_len-1'b1];

  always_comb begin
    if (view_index == '0) begin
      prediction = '0;
    end else if (view_first_row) begin
      prediction = west;
    end else if (view_column == '0) begin
      prediction = north;
    end else if (north_west >= west && north_west >= north) begin
      prediction = (west < north) ? west : north;
    end else if (north_west <= west && north_west <= north) begin
      prediction = (west > north) ? west : north;
    end else begin
      prediction = west + north - north_west;
    end
  end

  assign residual = value - prediction;
  assign mapped   = $signed(residual) >= 0 ? residual << 1 : ~(residual << 1);

  always_ff @(posedge clk) begin
    mapped_delayed[0] <= mapped;
    for (int stage = 1; stage < LATENCY; stage++) begin
      mapped_delayed[stage] <= mapped_delayed[stage-1];
    end
  end

  // Note the columns written in the current view
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      if (input_header) begin
        written <= '0;
      end
      if (row_write) begin
        written[row_write_addr] <= 1'b1;
      end
    end
  end

  // Control known out of reset
  valid_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(predict_select_valid));

  item_known :
  assert property (@(posedge clk) disable iff (checks_off) predict_select_valid |-> !$isunknown(
      predict_select_item
  ));

  // Row buffer is used safely
  row_no_collision :
  assert property (@(posedge clk) disable iff (checks_off)
      row_read && row_write |-> row_read_addr != row_write_addr);

  row_read_written :
  assert property (@(posedge clk) disable iff (checks_off) row_read |-> written[row_read_addr]);

  row_read_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      row_read |-> int'(row_read_addr) < int'(MAX_ROW_LEN));

  row_write_known :
  assert property (@(posedge clk) disable iff (checks_off) row_write |-> !$isunknown(
      {row_write_addr, row_write_data}
  ));

  // Items leave in order after a fixed latency
  fixed_latency :
  assert property (@(posedge clk) disable iff (checks_off || !pipeline_full)
      predict_select_valid == $past(
      frame_predict_valid, LATENCY
  ));

  kind_kept :
  assert property (@(posedge clk) disable iff (checks_off || !pipeline_full)
      predict_select_valid |-> predict_select_item.kind == entered.kind);

  header_kept :
  assert property (@(posedge clk) disable iff (checks_off || !pipeline_full)
      predict_select_valid && predict_select_item.kind == PC_KIND_HEADER
      |-> predict_select_item.word == entered.word
      && predict_select_item.row_len == entered.row_len
      && predict_select_item.force_raw == entered.force_raw);

  trailer_kept :
  assert property (@(posedge clk) disable iff (checks_off || !pipeline_full)
      predict_select_valid && predict_select_item.kind == PC_KIND_TRAILER
      |-> predict_select_item.word == entered.word
      && predict_select_item.close == entered.close);

  sample_side_kept :
  assert property (@(posedge clk) disable iff (checks_off || !pipeline_full)
      predict_select_valid && predict_select_item.kind == PC_KIND_SAMPLE
      |-> predict_select_item.word[PC_IN_W-1-:PC_SIDE_W] == entered.word[PC_IN_W-1-:PC_SIDE_W]
      && predict_select_item.block_pos == entered.block_pos);

  // Each sample leaves as its mapped residual
  residual_predicted :
  assert property (@(posedge clk) disable iff (checks_off || !pipeline_full)
      predict_select_valid && predict_select_item.kind == PC_KIND_SAMPLE
      |-> predict_select_item.word[PC_VALUE_W-1:0] == mapped_delayed[LATENCY-1]);

  // Cover every predictor case and both side outcomes
  cover_predict_zero :
  cover property (@(posedge clk) disable iff (checks_off)
      is_sample_s2 && select_s2 == PREDICT_ZERO);

  cover_predict_west :
  cover property (@(posedge clk) disable iff (checks_off)
      is_sample_s2 && select_s2 == PREDICT_WEST);

  cover_predict_north :
  cover property (@(posedge clk) disable iff (checks_off)
      is_sample_s2 && select_s2 == PREDICT_NORTH);

  cover_predict_edge :
  cover property (@(posedge clk) disable iff (checks_off)
      is_sample_s2 && select_s2 == PREDICT_EDGE);

  cover_side_same :
  cover property (@(posedge clk) disable iff (checks_off)
      predict_select_valid && predict_select_item.kind == PC_KIND_SAMPLE
      && predict_select_item.side_same);

  cover_side_changed :
  cover property (@(posedge clk) disable iff (checks_off)
      predict_select_valid && predict_select_item.kind == PC_KIND_SAMPLE
      && !predict_select_item.side_same);

  cover_read_and_write :
  cover property (@(posedge clk) disable iff (checks_off) row_read && row_write);

  cover_largest_residual :
  cover property (@(posedge clk) disable iff (checks_off)
      predict_select_valid && predict_select_item.kind == PC_KIND_SAMPLE
      && predict_select_item.word[PC_VALUE_W-1:0] == '1);

endmodule
