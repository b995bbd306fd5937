// APB4 register port

module vhc_apb_port #(
    parameter  int unsigned ADDR_W   = 12,
    parameter  int unsigned DATA_W   = 32,
    localparam int unsigned STRB_W   = DATA_W / 8,
    localparam int unsigned OFFSET_W = $clog2(STRB_W)
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic              psel,
    input  logic              penable,
    input  logic              pwrite,
    input  logic [ADDR_W-1:0] paddr,
    input  logic [DATA_W-1:0] pwdata,
    input  logic [STRB_W-1:0] pstrb,
    input  logic [       2:0] pprot,
    output logic [DATA_W-1:0] prdata,
    output logic              pready,
    output logic              pslverr,

    // Register decode in the first access cycle
    output logic              request_valid,
    output logic [ADDR_W-1:0] request_addr,
    output logic              request_write_accept,
    input  logic [DATA_W-1:0] request_read_data,
    input  logic              request_error,
    input  logic              request_wait,

    // Answer to a held read
    input logic              response_valid,
    input logic [DATA_W-1:0] response_read_data,
    input logic              response_error,

    // Accepted write in the completing cycle
    output logic              write_valid,
    output logic [ADDR_W-1:0] write_addr,
    output logic [DATA_W-1:0] write_data
);

  localparam int unsigned WORD_W = ADDR_W - OFFSET_W;
  localparam logic [STRB_W-1:0] STRB_FULL = '1;

  if (DATA_W != 16 && DATA_W != 32) begin : g_data_check
    $error("vhc_apb_port: DATA_W must be 16 or 32");
  end

  if (ADDR_W <= OFFSET_W) begin : g_addr_check
    $error("vhc_apb_port: ADDR_W must exceed the byte offset");
  end

  logic                apb_first_access;
  logic [  ADDR_W-1:0] apb_addr;
  logic                apb_error;
  logic                apb_write_ok;
  logic                apb_hold;
  logic                apb_answer;
  logic                held_done;

  logic                pready_s1;
  logic                pslverr_s1;
  logic [  DATA_W-1:0] prdata_s1;
  logic                read_held_q;
  logic                write_valid_s1;
  logic [  WORD_W-1:0] write_word_s1;
  logic [  ADDR_W-1:0] write_addr_s1;
  logic [  DATA_W-1:0] write_data_s1;

  logic [OFFSET_W+2:0] unused_apb;

  // Ignore the protection attributes and the byte offset
  assign unused_apb = {pprot, paddr[OFFSET_W-1:0]};

  // Decode the access in its first cycle
  assign apb_first_access = psel && penable && !pready_s1 && !read_held_q;
  assign apb_addr = {paddr[ADDR_W-1:OFFSET_W], OFFSET_W'(0)};
  assign apb_error = request_error || (pwrite && pstrb != STRB_FULL);
  assign apb_write_ok = apb_first_access && pwrite && !apb_error;

  // Hold a read that the decode answers later
  // A held read takes its data and error from the response, never from its first cycle.
  assign apb_hold = apb_first_access && !pwrite && request_wait;
  assign apb_answer = apb_first_access && !apb_hold;
  assign held_done = read_held_q && response_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_held_q <= 1'b0;
    end else if (apb_hold || held_done) begin
      read_held_q <= apb_hold;
    end
  end

  // Complete the access in its second cycle, or a held read after its response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_s1  <= 1'b0;
      pslverr_s1 <= 1'b0;
    end else begin
      pready_s1  <= apb_answer || held_done;
      pslverr_s1 <= (apb_answer && apb_error) || (held_done && response_error);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_s1 <= '0;
    end else if (held_done) begin
      prdata_s1 <= response_read_data;
    end else if (apb_answer) begin
      prdata_s1 <= pwrite ? '0 : request_read_data;
    end
  end

  // Hold the write for its completing cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
    end else begin
      write_valid_s1 <= apb_write_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_word_s1 <= '0;
      write_data_s1 <= '0;
    end else if (apb_write_ok) begin
      write_word_s1 <= paddr[ADDR_W-1:OFFSET_W];
      write_data_s1 <= pwdata;
    end
  end

  assign write_addr_s1 = {write_word_s1, OFFSET_W'(0)};

  // Outputs
  assign prdata = prdata_s1;
  assign pready = pready_s1;
  assign pslverr = pslverr_s1;
  assign request_valid = apb_first_access;
  assign request_addr = apb_addr;
  assign request_write_accept = apb_write_ok;
  assign write_valid = write_valid_s1;
  assign write_addr = write_addr_s1;
  assign write_data = write_data_s1;

endmodule
