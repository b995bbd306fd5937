// Simulation model of the fakeregfile_128x64 macro

module fakeregfile_128x64 #(
    localparam int unsigned DEPTH  = 128,
    localparam int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = 7
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Read the word as it was before the edge
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

  // Write the bits selected by the mask
  always @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Report a read and a write of one word at one edge
  // The macro leaves the read data of this case undefined, so the run counts it as a failure.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && wen_in === 1'b1 && raddr_in === waddr_in) begin
      $display("gl_model error: %m: read and write of word %0d at one edge, time %0t", raddr_in,
               $time);
    end
  end

endmodule
