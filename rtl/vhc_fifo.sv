// Synchronous FIFO

module vhc_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32,
    parameter bit USE_RAM = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic               push_fire;
  logic               pop_fire;
  logic [COUNT_W-1:0] count_next;

  if (DEPTH < 2 || DEPTH != 2 ** INDEX_W) begin : g_depth_check
    $error("vhc_fifo: DEPTH must be a power of two, at least 2");
  end

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Count entries
  always_comb begin
    count_next = count;
    if (push_fire && !pop_fire) begin
      count_next = count + 1'b1;
    end else if (!push_fire && pop_fire) begin
      count_next = count - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push_fire != pop_fire) begin
      count <= count_next;
    end
  end

  // Hold push ready low during reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_ready <= 1'b0;
    end else begin
      push_ready <= count_next != COUNT_W'(DEPTH);
    end
  end

  if (!USE_RAM) begin : g_flops
    logic [  WIDTH-1:0] entries     [DEPTH];
    logic [INDEX_W-1:0] write_index;
    logic [INDEX_W-1:0] read_index;

    // Store entry
    always_ff @(posedge clk) begin
      if (push_fire) begin
        entries[write_index] <= push_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_index <= '0;
      end else if (push_fire) begin
        write_index <= write_index + 1'b1;
      end
    end

    // Present oldest entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_index <= '0;
      end else if (pop_fire) begin
        read_index <= read_index + 1'b1;
      end
    end

    assign pop_valid = count != '0;
    assign pop_data  = entries[read_index];
  end else begin : g_ram
    // The RAM answers two cycles after a read, so a four-entry prefetch buffer holds the head of
    // the queue. Reads are issued while the buffer plus the reads in flight have room, which keeps
    // one pop per cycle going without a path from pop_ready to the RAM.
    localparam int unsigned PREFETCH_DEPTH = 4;
    localparam int unsigned PREFETCH_INDEX_W = $clog2(PREFETCH_DEPTH);
    localparam int unsigned PREFETCH_COUNT_W = PREFETCH_INDEX_W + 1;

    logic [           WIDTH-1:0] ram_rdata;
    logic [         INDEX_W-1:0] ram_write_index;
    logic [         INDEX_W-1:0] ram_read_index;
    logic [           INDEX_W:0] ram_count;
    logic                        ram_write;
    logic                        ram_read;
    logic                        read_valid_s1;
    logic                        read_valid_s2;
    logic                        bypass;
    logic [           WIDTH-1:0] prefetch_entries     [PREFETCH_DEPTH];
    logic [PREFETCH_INDEX_W-1:0] prefetch_write_index;
    logic [PREFETCH_INDEX_W-1:0] prefetch_read_index;
    logic [PREFETCH_COUNT_W-1:0] prefetch_count;
    logic [PREFETCH_COUNT_W-1:0] prefetch_reserved;
    logic                        prefetch_write;
    logic [           WIDTH-1:0] prefetch_wdata;

    assign prefetch_reserved = prefetch_count
        + PREFETCH_COUNT_W'(read_valid_s1)
        + PREFETCH_COUNT_W'(read_valid_s2);

    // Steer push to RAM or straight to prefetch buffer
    assign bypass = push_fire
        && (ram_count == '0)
        && !read_valid_s1
        && !read_valid_s2
        && (prefetch_count != PREFETCH_COUNT_W'(PREFETCH_DEPTH));
    assign ram_write = push_fire && !bypass;
    assign ram_read = (ram_count != '0) && (prefetch_reserved < PREFETCH_COUNT_W'(PREFETCH_DEPTH));

    vhc_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_storage (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (ram_read),
        .raddr(ram_read_index),
        .rdata(ram_rdata),
        .we   (ram_write),
        .waddr(ram_write_index),
        .wdata(push_data)
    );

    // Advance RAM pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_write_index <= '0;
      end else if (ram_write) begin
        ram_write_index <= ram_write_index + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_read_index <= '0;
      end else if (ram_read) begin
        ram_read_index <= ram_read_index + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count <= '0;
      end else if (ram_write && !ram_read) begin
        ram_count <= ram_count + 1'b1;
      end else if (!ram_write && ram_read) begin
        ram_count <= ram_count - 1'b1;
      end
    end

    // Track reads in flight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_s1 <= 1'b0;
        read_valid_s2 <= 1'b0;
      end else begin
        read_valid_s1 <= ram_read;
        read_valid_s2 <= read_valid_s1;
      end
    end

    // Fill prefetch buffer
    assign prefetch_write = read_valid_s2 || bypass;
    assign prefetch_wdata = read_valid_s2 ? ram_rdata : push_data;

    always_ff @(posedge clk) begin
      if (prefetch_write) begin
        prefetch_entries[prefetch_write_index] <= prefetch_wdata;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefetch_write_index <= '0;
      end else if (prefetch_write) begin
        prefetch_write_index <= prefetch_write_index + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefetch_read_index <= '0;
      end else if (pop_fire) begin
        prefetch_read_index <= prefetch_read_index + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prefetch_count <= '0;
      end else if (prefetch_write && !pop_fire) begin
        prefetch_count <= prefetch_count + 1'b1;
      end else if (!prefetch_write && pop_fire) begin
        prefetch_count <= prefetch_count - 1'b1;
      end
    end

    assign pop_valid = prefetch_count != '0;
    assign pop_data  = prefetch_entries[prefetch_read_index];
  end

endmodule
