// Single-port RAM wrapper

module vhc_ram_sp #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef VHC_SYNTH_MACROS
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit MACRO_STORAGE = DEPTH * WIDTH > FLOP_LIMIT_BITS;
`else
  localparam bit MACRO_STORAGE = 1'b0;
`endif

  logic read_request;
  logic read_valid_s1;

  if (DEPTH < 2) begin : g_depth_check
    $error("vhc_ram_sp: DEPTH must be at least 2");
  end

  assign read_request = ce && !we;

  // Track read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= read_request;
    end
  end

  if (!MACRO_STORAGE) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_data_s1;

    // Write and read array
    always_ff @(posedge clk) begin
      if (ce && we) begin
        memory[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (read_request) begin
        read_data_s1 <= memory[addr];
      end
    end

    // Output register
    always_ff @(posedge clk) begin
      if (read_valid_s1) begin
        rdata <= read_data_s1;
      end
    end
  end

`ifdef VHC_SYNTH_MACROS
  if (MACRO_STORAGE) begin : g_macros
    // The macro is chosen by shape. Depth tiles are called columns and width tiles lanes.
    localparam bit SMALL_SHAPE = (WIDTH <= 32) && (DEPTH <= 256);
    localparam int unsigned MACRO_DEPTH = SMALL_SHAPE ? 256 : (WIDTH <= 39) ? 2048 : 256;
    localparam int unsigned MACRO_WIDTH = SMALL_SHAPE ? 32 : (WIDTH <= 39) ? 39 : 256;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLUMNS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned LANES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned COLUMN_W = (COLUMNS > 1) ? $clog2(COLUMNS) : 1;
    localparam int unsigned ROW_BITS = LANES * MACRO_WIDTH;
    localparam int unsigned LOW_ADDR_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [    COLUMN_W-1:0] column_select;
    logic [    COLUMN_W-1:0] column_select_s1;
    logic [    COLUMN_W-1:0] column_select_s2;
    logic [    ROW_BITS-1:0] macro_wdata;
    logic [    ROW_BITS-1:0] macro_rdata      [COLUMNS];
    logic [    ROW_BITS-1:0] column_rdata_s2  [COLUMNS];

    // Split address and pad write data
    always_comb begin
      macro_addr = '0;
      macro_addr[LOW_ADDR_W-1:0] = addr[LOW_ADDR_W-1:0];
    end

    if (COLUMNS > 1) begin : g_column_select
      assign column_select = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single_column
      assign column_select = '0;
    end

    always_comb begin
      macro_wdata = '0;
      macro_wdata[WIDTH-1:0] = wdata;
    end

    // Macro array
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic column_enable;

      assign column_enable = ce && (column_select == COLUMN_W'(column));

      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        if (MACRO_WIDTH == 32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (column_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[lane*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[column][lane*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_WIDTH == 39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (column_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[lane*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[column][lane*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (column_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[lane*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[column][lane*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // Register column output
      always_ff @(posedge clk) begin
        if (read_valid_s1 && (column_select_s1 == COLUMN_W'(column))) begin
          column_rdata_s2[column] <= macro_rdata[column];
        end
      end
    end

    // Pipeline column select
    always_ff @(posedge clk) begin
      if (read_request) begin
        column_select_s1 <= column_select;
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid_s1) begin
        column_select_s2 <= column_select_s1;
      end
    end

    // Select column
    assign rdata = column_rdata_s2[column_select_s2][WIDTH-1:0];
  end
`endif

endmodule
