// Simulation model of the fakeram7_256x32 macro

module fakeram7_256x32 #(
    localparam int unsigned DEPTH  = 256,
    localparam int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Read at every enabled edge
  // A write edge reads too, so rd_out shows the old word, and rd_out holds while ce_in is low.
  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= memory[addr_in];
    end
  end

  // Write the whole word
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
  end

endmodule
