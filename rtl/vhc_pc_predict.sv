// Compressor sample predictor

module vhc_pc_predict
  import vhc_pc_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 256
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           frame_predict_valid,
    input  pc_frame_item_t frame_predict_item,
    output logic           predict_select_valid,
    output pc_resid_item_t predict_select_item
);

  localparam int unsigned ADDR_W = $clog2(MAX_ROW_LEN);
  localparam int unsigned BANK_WORDS = 2048;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);

  typedef enum logic [1:0] {
    PREDICT_ZERO  = 2'd0,
    PREDICT_WEST  = 2'd1,
    PREDICT_NORTH = 2'd2,
    PREDICT_EDGE  = 2'd3
  } predict_select_e;

  // Row buffer ports
  logic                             row_read;
  logic            [    ADDR_W-1:0] row_read_addr;
  logic            [PC_VALUE_W-1:0] row_read_data;
  logic                             row_write;
  logic            [    ADDR_W-1:0] row_write_addr;
  logic            [PC_VALUE_W-1:0] row_write_data;

  // Stage s1: row buffer write
  logic                             item_valid_s1;
  pc_frame_item_t                   item_s1;

  // Stage s2: neighbours, compares and edge sum
  logic                             item_valid_s2;
  pc_frame_item_t                   item_s2;
  pc_sample_t                       sample_s2;
  logic                             is_sample_s2;
  logic            [PC_VALUE_W-1:0] west_s2;
  logic            [PC_VALUE_W-1:0] north_s2;
  logic            [PC_VALUE_W-1:0] north_west_s2;
  logic                             west_ge_north_s2;
  logic                             corner_ge_west_s2;
  logic                             corner_ge_north_s2;
  logic                             corner_le_west_s2;
  logic                             corner_le_north_s2;
  logic            [PC_VALUE_W-1:0] edge_sum_s2;
  logic                             side_same_s2;
  pc_resid_item_t                   item_pass_s2;
  predict_select_e                  select_s2;
  logic            [PC_VALUE_W-1:0] last_value;
  logic            [PC_VALUE_W-1:0] last_north;
  logic            [ PC_SIDE_W-1:0] last_side;

  // Stage s3: residual and map
  logic                             item_valid_s3;
  pc_resid_item_t                   item_s3;
  pc_sample_t                       sample_s3;
  predict_select_e                  select_s3;
  logic            [PC_VALUE_W-1:0] west_s3;
  logic            [PC_VALUE_W-1:0] north_s3;
  logic            [PC_VALUE_W-1:0] edge_sum_s3;
  logic            [PC_VALUE_W-1:0] prediction_s3;
  logic            [PC_VALUE_W-1:0] residual_s3;
  pc_resid_t                        resid_s3;
  pc_resid_item_t                   item_out_s3;

  if (2 ** ADDR_W < MAX_ROW_LEN || MAX_ROW_LEN < PC_ROW_LEN_MIN) begin : g_depth_check
    $error("vhc_pc_predict: MAX_ROW_LEN out of range");
  end

  // Read the row above
  // Sample i reads column j, and sample i - 1 writes column j - 1 in the same cycle, so the two
  // ports never meet on one address while ROW_LEN is at least 2.
  assign row_read = frame_predict_valid && frame_predict_item.kind == PC_KIND_SAMPLE
      && !frame_predict_item.first_row;
  assign row_read_addr = frame_predict_item.column[ADDR_W-1:0];

  // Write this row one cycle after the read
  assign row_write = item_valid_s1 && item_s1.kind == PC_KIND_SAMPLE;
  assign row_write_addr = item_s1.column[ADDR_W-1:0];
  assign row_write_data = item_s1.word[PC_VALUE_W-1:0];

  // Split rows longer than one register-file array into two banks
  // The RAM wrapper maps at most 2,048 words to one array, and MAX_ROW_LEN can reach 4,095.
  if (MAX_ROW_LEN <= BANK_WORDS) begin : g_one_bank
    vhc_ram_1r1w #(
        .DEPTH(MAX_ROW_LEN),
        .WIDTH(PC_VALUE_W)
    ) u_row_buffer (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (row_read),
        .raddr(row_read_addr),
        .rdata(row_read_data),
        .we   (row_write),
        .waddr(row_write_addr),
        .wdata(row_write_data)
    );
  end else begin : g_two_banks
    localparam int unsigned UPPER_DEPTH = (MAX_ROW_LEN - BANK_WORDS < PC_ROW_LEN_MIN) ?
        PC_ROW_LEN_MIN : MAX_ROW_LEN - BANK_WORDS;
    localparam int unsigned UPPER_ADDR_W = $clog2(UPPER_DEPTH);

    logic                  read_upper;
    logic                  write_upper;
    logic                  read_valid_s1;
    logic                  read_upper_s1;
    logic                  read_upper_s2;
    logic [PC_VALUE_W-1:0] lower_read_data;
    logic [PC_VALUE_W-1:0] upper_read_data;

    assign read_upper  = row_read_addr[ADDR_W-1];
    assign write_upper = row_write_addr[ADDR_W-1];

    vhc_ram_1r1w #(
        .DEPTH(BANK_WORDS),
        .WIDTH(PC_VALUE_W)
    ) u_lower_buffer (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (row_read && !read_upper),
        .raddr(row_read_addr[BANK_ADDR_W-1:0]),
        .rdata(lower_read_data),
        .we   (row_write && !write_upper),
        .waddr(row_write_addr[BANK_ADDR_W-1:0]),
        .wdata(row_write_data)
    );

    vhc_ram_1r1w #(
        .DEPTH(UPPER_DEPTH),
        .WIDTH(PC_VALUE_W)
    ) u_upper_buffer (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (row_read && read_upper),
        .raddr(row_read_addr[UPPER_ADDR_W-1:0]),
        .rdata(upper_read_data),
        .we   (row_write && write_upper),
        .waddr(row_write_addr[UPPER_ADDR_W-1:0]),
        .wdata(row_write_data)
    );

    // Follow the bank of each read to its data
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_s1 <= 1'b0;
      end else begin
        read_valid_s1 <= row_read;
      end
    end

    always_ff @(posedge clk) begin
      if (row_read) begin
        read_upper_s1 <= read_upper;
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid_s1) begin
        read_upper_s2 <= read_upper_s1;
      end
    end

    assign row_read_data = read_upper_s2 ? upper_read_data : lower_read_data;
  end

  // Register stage s1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s1 <= 1'b0;
    end else begin
      item_valid_s1 <= frame_predict_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_predict_valid) begin
      item_s1 <= frame_predict_item;
    end
  end

  // Register stage s2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s2 <= 1'b0;
    end else begin
      item_valid_s2 <= item_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_s1) begin
      item_s2 <= item_s1;
    end
  end

  assign sample_s2 = pc_sample_t'(item_s2.word);
  assign is_sample_s2 = item_valid_s2 && item_s2.kind == PC_KIND_SAMPLE;

  // Keep the previous sample of the view
  // NW of a sample is N of the sample before it, which read the row buffer one column to the
  // left. Where that sample lay in row 0 the held value is stale, but NW is not used there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_side <= '0;
    end else if (item_valid_s2 && item_s2.kind == PC_KIND_HEADER) begin
      last_side <= '0;
    end else if (is_sample_s2) begin
      last_side <= sample_s2.side;
    end
  end

  always_ff @(posedge clk) begin
    if (is_sample_s2) begin
      last_value <= sample_s2.value;
      last_north <= row_read_data;
    end
  end

  assign west_s2 = last_value;
  assign north_s2 = row_read_data;
  assign north_west_s2 = last_north;

  // Compare neighbours as signed values
  assign west_ge_north_s2 = $signed(west_s2) >= $signed(north_s2);
  assign corner_ge_west_s2 = $signed(north_west_s2) >= $signed(west_s2);
  assign corner_ge_north_s2 = $signed(north_west_s2) >= $signed(north_s2);
  assign corner_le_west_s2 = $signed(north_west_s2) <= $signed(west_s2);
  assign corner_le_north_s2 = $signed(north_west_s2) <= $signed(north_s2);
  assign edge_sum_s2 = west_s2 + north_s2 - north_west_s2;
  assign side_same_s2 = sample_s2.side == last_side;

  // Carry the fields that leave the unit
  always_comb begin
    item_pass_s2 = '0;
    item_pass_s2.kind = item_s2.kind;
    item_pass_s2.word = item_s2.word;
    item_pass_s2.side_same = is_sample_s2 && side_same_s2;
    item_pass_s2.row_len = item_s2.row_len;
    item_pass_s2.force_raw = item_s2.force_raw;
    item_pass_s2.block_pos = item_s2.block_pos;
    item_pass_s2.close = item_s2.close;
  end

  // Select the predictor by position and edge
  always_comb begin
    if (item_s2.first_row && item_s2.column == '0) begin
      select_s2 = PREDICT_ZERO;
    end else if (item_s2.first_row) begin
      select_s2 = PREDICT_WEST;
    end else if (item_s2.column == '0) begin
      select_s2 = PREDICT_NORTH;
    end else if (corner_ge_west_s2 && corner_ge_north_s2) begin
      select_s2 = west_ge_north_s2 ? PREDICT_NORTH : PREDICT_WEST;
    end else if (corner_le_west_s2 && corner_le_north_s2) begin
      select_s2 = west_ge_north_s2 ? PREDICT_WEST : PREDICT_NORTH;
    end else begin
      select_s2 = PREDICT_EDGE;
    end
  end

  // Register stage s3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s3 <= 1'b0;
    end else begin
      item_valid_s3 <= item_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_s2) begin
      item_s3 <= item_pass_s2;
      select_s3 <= select_s2;
      west_s3 <= west_s2;
      north_s3 <= north_s2;
      edge_sum_s3 <= edge_sum_s2;
    end
  end

  assign sample_s3 = pc_sample_t'(item_s3.word);

  // Form the residual modulo 2^24 and map it
  always_comb begin
    case (select_s3)
      PREDICT_WEST: prediction_s3 = west_s3;
      PREDICT_NORTH: prediction_s3 = north_s3;
      PREDICT_EDGE: prediction_s3 = edge_sum_s3;
      default: prediction_s3 = '0;
    endcase
  end

  assign residual_s3 = sample_s3.value - prediction_s3;
  assign resid_s3.side = sample_s3.side;
  assign resid_s3.mapped = {residual_s3[PC_VALUE_W-2:0], 1'b0} ^ {PC_VALUE_W{residual_s3[PC_VALUE_W-1]}};

  always_comb begin
    item_out_s3 = item_s3;
    if (item_s3.kind == PC_KIND_SAMPLE) begin
      item_out_s3.word = resid_s3;
    end
  end

  // Register the item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      predict_select_valid <= 1'b0;
    end else begin
      predict_select_valid <= item_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_s3) begin
      predict_select_item <= item_out_s3;
    end
  end

endmodule
