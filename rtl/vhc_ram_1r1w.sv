// One-read one-write RAM wrapper

module vhc_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

`ifdef VHC_SYNTH_MACROS
  // Map an array of exactly 4,096 bits to a macro too, because one 64 x 64 register file is
  // several times smaller than 4,096 flops.
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit MACRO_STORAGE = DEPTH * WIDTH >= FLOP_LIMIT_BITS;
`else
  localparam bit MACRO_STORAGE = 1'b0;
`endif

  logic read_valid_s1;

  if (DEPTH < 2) begin : g_depth_check
    $error("vhc_ram_1r1w: DEPTH must be at least 2");
  end

  // Track read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
    end else begin
      read_valid_s1 <= re;
    end
  end

  // A read and a write of one address in the same cycle return the old word from the flop array.
  // The register-file macro leaves this case undefined, so callers must never issue it.
  if (!MACRO_STORAGE) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_data_s1;

    // Write and read array
    always_ff @(posedge clk) begin
      if (we) begin
        memory[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        read_data_s1 <= memory[raddr];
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
    // Depth tiles are called columns and width tiles lanes
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned MAX_COLUMNS = 16;
    localparam int unsigned MAX_LANES = 8;
    localparam int unsigned COLUMNS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned LANES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned COLUMN_W = (COLUMNS > 1) ? $clog2(COLUMNS) : 1;
    localparam int unsigned ROW_BITS = LANES * MACRO_WIDTH;
    localparam int unsigned LOW_ADDR_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;

    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [    COLUMN_W-1:0] read_column;
    logic [    COLUMN_W-1:0] write_column;
    logic [    COLUMN_W-1:0] read_column_s1;
    logic [    COLUMN_W-1:0] read_column_s2;
    logic [    ROW_BITS-1:0] macro_wdata;
    logic [    ROW_BITS-1:0] macro_rdata    [COLUMNS];
    logic [    ROW_BITS-1:0] column_rdata_s2[COLUMNS];

    if (COLUMNS > MAX_COLUMNS || LANES > MAX_LANES) begin : g_shape_check
      $error(
          "vhc_ram_1r1w: %0d x %0d bits has no register-file mapping (at most %0d words by %0d bits); split the storage",
          DEPTH,
          WIDTH,
          MAX_COLUMNS * MACRO_DEPTH,
          MAX_LANES * MACRO_WIDTH
      );
    end

    // Split addresses and pad write data
    always_comb begin
      macro_raddr = '0;
      macro_waddr = '0;
      macro_raddr[LOW_ADDR_W-1:0] = raddr[LOW_ADDR_W-1:0];
      macro_waddr[LOW_ADDR_W-1:0] = waddr[LOW_ADDR_W-1:0];
    end

    if (COLUMNS > 1) begin : g_column_select
      assign read_column  = raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_column = waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single_column
      assign read_column  = '0;
      assign write_column = '0;
    end

    always_comb begin
      macro_wdata = '0;
      macro_wdata[WIDTH-1:0] = wdata;
    end

    // Register-file array
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic column_read;
      logic column_write;

      assign column_read  = re && (read_column == COLUMN_W'(column));
      assign column_write = we && (write_column == COLUMN_W'(column));

      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (column_read),
              .raddr_in (macro_raddr),
              .rdata_out(macro_rdata[column][lane*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (column_write),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata[lane*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (column_read),
              .raddr_in (macro_raddr),
              .rdata_out(macro_rdata[column][lane*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (column_write),
              .waddr_in (macro_waddr),
              .wdata_in (macro_wdata[lane*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end

      // Register column output
      always_ff @(posedge clk) begin
        if (read_valid_s1 && (read_column_s1 == COLUMN_W'(column))) begin
          column_rdata_s2[column] <= macro_rdata[column];
        end
      end
    end

    // Pipeline column select
    always_ff @(posedge clk) begin
      if (re) begin
        read_column_s1 <= read_column;
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid_s1) begin
        read_column_s2 <= read_column_s1;
      end
    end

    // Select column
    assign rdata = column_rdata_s2[read_column_s2][WIDTH-1:0];
  end
`endif

endmodule
