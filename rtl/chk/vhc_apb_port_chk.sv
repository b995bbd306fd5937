// APB4 register port checker

module vhc_apb_port_chk #(
    parameter  int unsigned ADDR_W   = 12,
    parameter  int unsigned DATA_W   = 32,
    localparam int unsigned STRB_W   = DATA_W / 8,
    localparam int unsigned OFFSET_W = $clog2(STRB_W)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [DATA_W-1:0] pwdata,
    input logic [STRB_W-1:0] pstrb,
    input logic [DATA_W-1:0] prdata,
    input logic              pready,
    input logic              pslverr,
    input logic              request_valid,
    input logic [ADDR_W-1:0] request_addr,
    input logic              request_write_accept,
    input logic [DATA_W-1:0] request_read_data,
    input logic              request_error,
    input logic              request_wait,
    input logic              response_valid,
    input logic [DATA_W-1:0] response_read_data,
    input logic              response_error,
    input logic              write_valid,
    input logic [ADDR_W-1:0] write_addr,
    input logic [DATA_W-1:0] write_data,
    input logic              read_held
);

  localparam logic [STRB_W-1:0] STRB_FULL = '1;

  // Arm after the second clock edge in reset
  // Simulation starts from random state, and a flop whose reset was already low at time
  // zero only resets at the first clock edge, so nothing is checked before the edge after it.
  logic reset_armed;
  logic reset_seen;
  logic checks_off;

  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  // Classify the first access cycle
  logic hold_request;
  logic answer_request;
  logic partial_write;

  assign hold_request   = request_valid && !pwrite && request_wait;
  assign answer_request = request_valid && !hold_request;
  assign partial_write  = pwrite && pstrb != STRB_FULL;

  // Outputs known out of reset
  outputs_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {pready, pslverr, request_valid, request_write_accept, write_valid, read_held}
  ));

  prdata_known :
  assert property (@(posedge clk) disable iff (checks_off) pready |-> !$isunknown(prdata));

  quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !pready && !pslverr && prdata == '0
      && !write_valid && !read_held);

  // Requester holds the access until it completes
  access_held :
  assert property (@(posedge clk) disable iff (checks_off) psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb}
  ));

  // One request per access, in its first cycle
  request_in_first_cycle :
  assert property (@(posedge clk) disable iff (checks_off)
      request_valid == (psel && penable && !pready && !read_held));

  request_address_aligned :
  assert property (@(posedge clk) disable iff (checks_off)
      request_valid |-> request_addr == {paddr[ADDR_W-1:OFFSET_W], OFFSET_W'(0)});

  // Ready only in the access phase, for one cycle, never in the first
  ready_only_in_access :
  assert property (@(posedge clk) disable iff (checks_off) pready |-> psel && penable);

  ready_one_cycle :
  assert property (@(posedge clk) disable iff (checks_off) pready |=> !pready);

  wait_in_first_cycle :
  assert property (@(posedge clk) disable iff (checks_off) psel && penable && !$past(
      psel && penable
  ) |-> !pready);

  error_only_with_ready :
  assert property (@(posedge clk) disable iff (checks_off) pslverr |-> pready);

  // Answer an access in its second cycle
  answer_in_second_cycle :
  assert property (@(posedge clk) disable iff (checks_off) answer_request |=> pready && !read_held);

  read_answered :
  assert property (@(posedge clk) disable iff (checks_off)
      answer_request && !pwrite |=> prdata == $past(
      request_read_data
  ) && pslverr == $past(
      request_error
  ));

  write_answered :
  assert property (@(posedge clk) disable iff (checks_off)
      answer_request && pwrite |=> prdata == '0 && pslverr == $past(
      request_error || partial_write
  ));

  // Hold a waiting read until its response
  read_held_until_response :
  assert property (@(posedge clk) disable iff (checks_off) hold_request |=> read_held && !pready);

  held_read_waits :
  assert property (@(posedge clk) disable iff (checks_off)
      read_held && !response_valid |=> read_held && !pready);

  held_read_answered :
  assert property (@(posedge clk) disable iff (checks_off)
      read_held && response_valid |=> pready && !read_held && prdata == $past(
      response_read_data
  ) && pslverr == $past(
      response_error
  ));

  // The register decode answers only a held read
  response_only_when_held :
  assert property (@(posedge clk) disable iff (checks_off) response_valid |-> read_held);

  // Pass an accepted write on in the completing cycle
  write_accept_rule :
  assert property (@(posedge clk) disable iff (checks_off)
      request_write_accept == (request_valid && pwrite && !request_error && !partial_write));

  write_follows_accept :
  assert property (@(posedge clk) disable iff (checks_off)
      request_write_accept |=> write_valid && write_addr == $past(
      request_addr
  ) && write_data == $past(
      pwdata
  ));

  write_only_after_accept :
  assert property (@(posedge clk) disable iff (checks_off) !request_write_accept |=> !write_valid);

  write_completes_access :
  assert property (@(posedge clk) disable iff (checks_off)
      write_valid |-> pready && pwrite && !pslverr);

  // Interesting cases
  held_read_cover :
  cover property (@(posedge clk) disable iff (checks_off) read_held && response_valid);

  held_read_error_cover :
  cover property (@(posedge clk) disable iff (checks_off)
      read_held && response_valid && response_error);

  partial_write_cover :
  cover property (@(posedge clk) disable iff (checks_off) pready && pwrite && pslverr);

endmodule
