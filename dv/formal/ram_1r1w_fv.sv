// RAM read-back proof harness

module ram_1r1w_fv #(
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned WIDTH  = 2,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic              we,
    input logic [ADDR_W-1:0] waddr,
    input logic [ WIDTH-1:0] wdata,
    input logic [ADDR_W-1:0] watch_addr
);

  logic [ WIDTH-1:0] rdata;
  logic              reset_done = 1'b0;
  logic [ADDR_W-1:0] watch_addr_q;
  logic              written;
  logic [ WIDTH-1:0] watch_word;
  logic              read_s1;
  logic              read_s2;
  logic              known_s1;
  logic              known_s2;
  logic [ WIDTH-1:0] expected_s1;
  logic [ WIDTH-1:0] expected_s2;
  logic [ WIDTH-1:0] rdata_q;
  logic              out_of_reset;

  vhc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  // Start in reset, reset at any time, and hold the watched address
  always_ff @(posedge clk) begin
    reset_done   <= 1'b1;
    watch_addr_q <= watch_addr;
  end

  always_comb begin
    assume (reset_done || !rst_n);
    assume (!reset_done || (watch_addr == watch_addr_q));
  end

  // Keep the last word written to the watched address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= 1'b0;
    end else if (we && (waddr == watch_addr)) begin
      written <= 1'b1;
    end
    if (we && (waddr == watch_addr)) begin
      watch_word <= wdata;
    end
  end

  // Follow reads of the watched address, which return the word from before a write in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      read_s2 <= 1'b0;
    end else begin
      read_s1 <= re;
      read_s2 <= read_s1;
    end
    if (re) begin
      known_s1    <= rst_n && written && (raddr == watch_addr);
      expected_s1 <= watch_word;
    end else begin
      known_s1 <= 1'b0;
    end
    known_s2     <= rst_n && read_s1 && known_s1;
    expected_s2  <= expected_s1;
    rdata_q      <= rdata;
    out_of_reset <= rst_n;
  end

  // Stored word matches
  always_comb begin
    if (rst_n && written) begin
      assert (u_ram.g_flops.memory[watch_addr] == watch_word);
    end
  end

  // Read returns it two cycles later and holds otherwise
  always_comb begin
    if (rst_n && known_s2) begin
      assert (rdata == expected_s2);
    end
    if (rst_n && out_of_reset && !read_s2) begin
      assert (rdata == rdata_q);
    end
  end

endmodule
