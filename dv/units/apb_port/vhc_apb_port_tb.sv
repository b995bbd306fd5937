// APB4 register port harness

module vhc_apb_port_tb #(
    localparam int unsigned ADDR_W        = 12,
    localparam int unsigned DATA_W        = 32,
    localparam int unsigned DELAY_W       = 4,
    localparam int unsigned NUM_WORDS     = 8,
    localparam int unsigned TABLE_WORDS   = 64,
    localparam int unsigned TABLE_DEPTH   = 48,
    localparam int unsigned TABLE_INDEX_W = $clog2(TABLE_WORDS),
    localparam int unsigned RAM_ADDR_W    = $clog2(TABLE_DEPTH)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [ ADDR_W-1:0] paddr,
    input  logic [ DATA_W-1:0] pwdata,
    input  logic [        3:0] pstrb,
    input  logic [        2:0] pprot,
    output logic [ DATA_W-1:0] prdata,
    output logic               pready,
    output logic               pslverr,
    input  logic [DELAY_W-1:0] response_delay
);

  // Register map of the harness
  localparam logic [ADDR_W-1:0] WORDS_BASE = 12'h000;
  localparam logic [ADDR_W-1:0] LIMIT_ADDR = 12'h020;
  localparam logic [ADDR_W-1:0] TABLE_BASE = 12'h100;
  localparam logic [DATA_W-1:0] LIMIT_MAX = 32'h0000_00FF;
  localparam int unsigned WORDS_LSB = $clog2(NUM_WORDS) + 2;
  localparam int unsigned TABLE_LSB = TABLE_INDEX_W + 2;

  logic                     request_valid;
  logic [       ADDR_W-1:0] request_addr;
  logic [       DATA_W-1:0] request_read_data;
  logic                     request_error;
  logic                     request_wait;
  logic                     response_valid;
  logic [       DATA_W-1:0] response_read_data;
  logic                     response_error;
  logic                     write_valid;
  logic [       ADDR_W-1:0] write_addr;
  logic [       DATA_W-1:0] write_data;

  logic [       DATA_W-1:0] words_q            [NUM_WORDS];
  logic [       DATA_W-1:0] limit_q;
  logic                     words_hit;
  logic                     table_hit;
  logic [TABLE_INDEX_W-1:0] table_index;
  logic                     table_in_range;
  logic                     write_words_hit;
  logic                     write_table_hit;

  logic                     pending_q;
  logic                     pending_in_range_q;
  logic [        DELAY_W:0] pending_count_q;
  logic                     ram_read;
  logic                     ram_write;
  logic [   RAM_ADDR_W-1:0] ram_addr;
  logic [       DATA_W-1:0] ram_rdata;

  vhc_apb_port #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_port (
      .clk                 (clk),
      .rst_n               (rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .request_valid       (request_valid),
      .request_addr        (request_addr),
      // verilator lint_off PINCONNECTEMPTY
      .request_write_accept(),
      // verilator lint_on PINCONNECTEMPTY
      .request_read_data   (request_read_data),
      .request_error       (request_error),
      .request_wait        (request_wait),
      .response_valid      (response_valid),
      .response_read_data  (response_read_data),
      .response_error      (response_error),
      .write_valid         (write_valid),
      .write_addr          (write_addr),
      .write_data          (write_data)
  );

  // Decode the request
  assign words_hit = request_addr[ADDR_W-1:WORDS_LSB] == WORDS_BASE[ADDR_W-1:WORDS_LSB];
  assign table_hit = request_addr[ADDR_W-1:TABLE_LSB] == TABLE_BASE[ADDR_W-1:TABLE_LSB];
  assign table_index = request_addr[TABLE_LSB-1:2];
  assign table_in_range = table_index < TABLE_INDEX_W'(TABLE_DEPTH);

  // Refuse a limit above LIMIT_MAX and a table write past the table's depth
  always_comb begin
    request_read_data = '0;
    request_error = 1'b0;
    request_wait = 1'b0;
    if (words_hit) begin
      request_read_data = words_q[request_addr[WORDS_LSB-1:2]];
    end else if (request_addr == LIMIT_ADDR) begin
      request_read_data = limit_q;
      request_error = pwrite && pwdata > LIMIT_MAX;
    end else if (table_hit) begin
      request_error = pwrite && !table_in_range;
      request_wait  = 1'b1;
    end else begin
      request_error = 1'b1;
    end
  end

  // Write the registers in the completing cycle
  assign write_words_hit = write_valid
      && write_addr[ADDR_W-1:WORDS_LSB] == WORDS_BASE[ADDR_W-1:WORDS_LSB];
  assign write_table_hit = write_valid
      && write_addr[ADDR_W-1:TABLE_LSB] == TABLE_BASE[ADDR_W-1:TABLE_LSB];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_WORDS; i++) begin
        words_q[i] <= '0;
      end
    end else if (write_words_hit) begin
      words_q[write_addr[WORDS_LSB-1:2]] <= write_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else if (write_valid && write_addr == LIMIT_ADDR) begin
      limit_q <= write_data;
    end
  end

  // Read the table RAM for a held read
  // A table read past the depth reads nothing and answers one cycle sooner, with an error.
  assign ram_read  = request_valid && !pwrite && table_hit && table_in_range;
  assign ram_write = write_table_hit;
  assign ram_addr  = ram_write ? RAM_ADDR_W'(write_addr[TABLE_LSB-1:2]) : RAM_ADDR_W'(table_index);

  vhc_ram_sp #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(DATA_W)
  ) u_table (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (ram_read || ram_write),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(write_data),
      .rdata(ram_rdata)
  );

  // Answer after the RAM latency plus the delay the test asks for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q          <= 1'b0;
      pending_in_range_q <= 1'b0;
      pending_count_q    <= '0;
    end else if (request_valid && !pwrite && table_hit) begin
      pending_q          <= 1'b1;
      pending_in_range_q <= table_in_range;
      pending_count_q    <= (DELAY_W + 1)'(response_delay) + (DELAY_W + 1)'(table_in_range);
    end else if (response_valid) begin
      pending_q <= 1'b0;
    end else if (pending_q) begin
      pending_count_q <= pending_count_q - 1'b1;
    end
  end

  assign response_valid = pending_q && pending_count_q == '0;
  assign response_read_data = pending_in_range_q ? ram_rdata : '0;
  assign response_error = !pending_in_range_q;

endmodule
