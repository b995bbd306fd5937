// Photon-counting register block

module vhc_pcd_ctrl
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 512,
    parameter int unsigned MAX_PIXELS  = 16384,
    parameter int unsigned COUNT_W     = 32
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [PCD_APB_ADDR_W-1:0] paddr,
    input  logic [PCD_APB_DATA_W-1:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic [PCD_APB_DATA_W-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,

    output logic irq,

    // View settings
    output logic                        ctrl_ingest_enable,
    output logic [      PCD_GEOM_W-1:0] ctrl_ingest_row_len,
    output logic [      PCD_GEOM_W-1:0] ctrl_ingest_num_rows,
    output logic [PCD_RATE_SCALE_W-1:0] ctrl_ingest_rate_scale,

    // Table group
    output logic                                    ctrl_table_request_valid,
    output pcd_table_request_t                      ctrl_table_request,
    input  logic                                    table_ctrl_response_valid,
    input  logic               [PCD_APB_DATA_W-1:0] table_ctrl_rdata,
    input  logic                                    table_ctrl_error,

    // Status and events
    input logic                      ingest_ctrl_view_open,
    input logic                      ingest_ctrl_idle,
    input logic                      table_ctrl_swap_pending,
    input logic                      table_ctrl_shadow_busy,
    input logic                      table_ctrl_active_valid,
    input logic                      table_ctrl_shadow_valid,
    input logic                      table_ctrl_active_set,
    input logic                      table_ctrl_empty,
    input logic                      egress_ctrl_empty,
    input logic [PCD_EV_REFUSED-1:0] unit_ctrl_events
);

  localparam int unsigned ROW_LEN_LIMIT = 2048;
  localparam int unsigned PIXELS_LIMIT = 65536;
  localparam int unsigned COUNT_W_MIN = 8;
  localparam int unsigned COUNT_W_MAX = 32;
  localparam int unsigned WORD_W = PCD_APB_ADDR_W - 2;
  localparam int unsigned COUNT_INDEX_W = $clog2(PCD_NUM_EVENTS);

  // COUNT_0 to COUNT_17 sit in a block of 32 words at 0x200
  localparam int unsigned COUNT_BLOCK_LSB = COUNT_INDEX_W + 2;
  localparam int unsigned COUNT_BLOCK_W = PCD_APB_ADDR_W - COUNT_BLOCK_LSB;
  localparam logic [COUNT_BLOCK_W-1:0] COUNT_BLOCK = PCD_REG_COUNT_BASE[PCD_APB_ADDR_W-1:COUNT_BLOCK_LSB];

  // Table group words, forwarded to the table unit
  localparam logic [WORD_W-1:0] TABLE_FIRST_WORD = PCD_REG_TABLE_ID[PCD_APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] TABLE_LAST_WORD = PCD_REG_TABLE_VALID[PCD_APB_ADDR_W-1:2];

  // Geometry reset values and product operands
  // A row length up to MAX_ROW_LEN and a row count below MAX_PIXELS fit the operands, and any
  // written value beyond them is refused by its range check.
  localparam int unsigned NUM_ROWS_RESET = MAX_PIXELS / MAX_ROW_LEN;
  localparam int unsigned ROW_OPERAND_W = $clog2(MAX_ROW_LEN) + 1;
  localparam int unsigned ROWS_OPERAND_W = $clog2(MAX_PIXELS);
  localparam int unsigned ROWS_LOW_W = ROWS_OPERAND_W / 2;
  localparam int unsigned ROWS_HIGH_W = ROWS_OPERAND_W - ROWS_LOW_W;
  localparam int unsigned PRODUCT_W = ROW_OPERAND_W + ROWS_OPERAND_W;
  localparam logic [PCD_APB_DATA_W-1:0] ROWS_OPERAND_LIMIT = MAX_PIXELS;

  if (MAX_ROW_LEN < 8 || MAX_ROW_LEN > ROW_LEN_LIMIT || 2 ** $clog2(
          MAX_ROW_LEN
      ) != MAX_ROW_LEN) begin : g_row_len_check
    $error("vhc_pcd_ctrl: MAX_ROW_LEN must be a power of two from 8 to 2048");
  end

  if (MAX_PIXELS < 2 * MAX_ROW_LEN || MAX_PIXELS > PIXELS_LIMIT || 2 ** $clog2(
          MAX_PIXELS
      ) != MAX_PIXELS) begin : g_pixels_check
    $error("vhc_pcd_ctrl: MAX_PIXELS must be a power of two from 2 MAX_ROW_LEN to 65536");
  end

  if (COUNT_W < COUNT_W_MIN || COUNT_W > COUNT_W_MAX) begin : g_count_w_check
    $error("vhc_pcd_ctrl: COUNT_W must be 8 to 32");
  end

  if (PCD_REG_COUNT_BASE[COUNT_BLOCK_LSB-1:0] != '0) begin : g_map_check
    $error("vhc_pcd_ctrl: the counter block must be aligned to its size");
  end

  // Access decode
  logic                                              port_pwrite;
  logic                                              apb_first_access;
  logic [           PCD_APB_ADDR_W-1:0]              apb_addr;
  logic [                   WORD_W-1:0]              apb_word;
  logic                                              apb_table_group;
  logic                                              apb_table_forward;
  logic                                              apb_local_hit;
  logic                                              apb_error;
  logic [           PCD_APB_DATA_W-1:0]              apb_read_data;
  logic                                              apb_count_hit;
  logic [            COUNT_INDEX_W-1:0]              apb_count_index;
  logic [           PCD_APB_DATA_W-1:0]              response_read_data;

  // Geometry checks
  logic                                              product_rows_write;
  logic [            ROW_OPERAND_W-1:0]              product_row_len;
  logic [           ROWS_OPERAND_W-1:0]              product_rows;
  logic [ ROW_OPERAND_W+ROWS_LOW_W-1:0]              partial_low_s1;
  logic [ROW_OPERAND_W+ROWS_HIGH_W-1:0]              partial_high_s1;
  logic [                PRODUCT_W-1:0]              product;
  logic                                              product_too_large;
  logic                                              row_len_refused;
  logic                                              num_rows_refused;

  // Completed writes
  logic                                              write_valid_s1;
  logic [           PCD_APB_ADDR_W-1:0]              write_addr_s1;
  logic [           PCD_APB_DATA_W-1:0]              write_data_s1;

  // Registers
  logic                                              enable_q;
  logic [               PCD_GEOM_W-1:0]              row_len_q;
  logic [               PCD_GEOM_W-1:0]              num_rows_q;
  logic [         PCD_RATE_SCALE_W-1:0]              rate_scale_q;
  logic [           PCD_APB_DATA_W-1:0]              status_word;

  // Events and interrupt
  logic                                              refused_event;
  logic [           PCD_NUM_EVENTS-1:0]              events;
  logic [           PCD_NUM_EVENTS-1:0]              irq_status_q;
  logic [           PCD_NUM_EVENTS-1:0]              irq_enable_q;
  logic [           PCD_NUM_EVENTS-1:0]              irq_clear;
  logic                                              irq_q;
  logic                                              counter_clear_valid;
  logic [            COUNT_INDEX_W-1:0]              counter_clear_index;
  logic [           PCD_NUM_EVENTS-1:0][COUNT_W-1:0] counter_counts;

  // Find the table group
  assign apb_word = paddr[PCD_APB_ADDR_W-1:2];
  assign apb_table_group = apb_word >= TABLE_FIRST_WORD && apb_word <= TABLE_LAST_WORD;
  assign apb_table_forward = apb_table_group && !(pwrite && pstrb != 4'hF);

  // Serve the APB4 access
  // The port holds only reads for a late answer, so a forwarded table write is shown to it as a
  // held read, and the table unit performs the write from the forwarded request. A table write
  // with a partial strobe stays a write, which the port refuses at once.
  assign port_pwrite = pwrite && !apb_table_forward;
  assign response_read_data = (pwrite || table_ctrl_error) ? '0 : table_ctrl_rdata;

  vhc_apb_port #(
      .ADDR_W(PCD_APB_ADDR_W),
      .DATA_W(PCD_APB_DATA_W)
  ) u_port (
      .clk                 (clk),
      .rst_n               (rst_n),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (port_pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .request_valid       (apb_first_access),
      .request_addr        (apb_addr),
      // verilator lint_off PINCONNECTEMPTY
      .request_write_accept(),
      // verilator lint_on PINCONNECTEMPTY
      .request_read_data   (apb_read_data),
      .request_error       (apb_error),
      .request_wait        (apb_table_group),
      .response_valid      (table_ctrl_response_valid),
      .response_read_data  (response_read_data),
      .response_error      (table_ctrl_error),
      .write_valid         (write_valid_s1),
      .write_addr          (write_addr_s1),
      .write_data          (write_data_s1)
  );

  // Forward the table group in the first access cycle
  assign ctrl_table_request_valid = apb_first_access && apb_table_forward;
  assign ctrl_table_request = '{write: pwrite, addr: apb_addr, wdata: pwdata};

  // Multiply the written geometry by the other register
  // The partial products are registered in every cycle with psel high, so the first access
  // cycle only adds those of the setup cycle and compares the sum. They have no reset, because
  // an access whose setup phase falls in the last reset cycle still needs them.
  assign product_rows_write = apb_word == PCD_REG_NUM_ROWS[PCD_APB_ADDR_W-1:2];
  assign product_row_len = product_rows_write ? row_len_q[ROW_OPERAND_W-1:0]
      : pwdata[ROW_OPERAND_W-1:0];
  assign product_rows = product_rows_write ? pwdata[ROWS_OPERAND_W-1:0]
      : num_rows_q[ROWS_OPERAND_W-1:0];

  always_ff @(posedge clk) begin
    if (psel) begin
      partial_low_s1  <= product_row_len * product_rows[ROWS_LOW_W-1:0];
      partial_high_s1 <= product_row_len * product_rows[ROWS_OPERAND_W-1:ROWS_LOW_W];
    end
  end

  assign product = PRODUCT_W'(partial_low_s1) + (PRODUCT_W'(partial_high_s1) << ROWS_LOW_W);
  assign product_too_large = product > PRODUCT_W'(MAX_PIXELS);

  // Refuse a geometry outside its range or past MAX_PIXELS, judged on all 32 bits
  assign row_len_refused = pwrite && apb_addr == PCD_REG_ROW_LEN
      && (pwdata < PCD_ROW_LEN_MIN || pwdata > MAX_ROW_LEN || product_too_large);
  assign num_rows_refused = pwrite && apb_addr == PCD_REG_NUM_ROWS
      && (pwdata < PCD_NUM_ROWS_MIN || pwdata >= ROWS_OPERAND_LIMIT || product_too_large);

  // The table group takes its error from the table unit, or from the strobe check of the port
  assign apb_error = !apb_table_group && (!apb_local_hit || row_len_refused || num_rows_refused);

  // Find the counter block
  assign apb_count_index = apb_addr[COUNT_BLOCK_LSB-1:2];
  assign apb_count_hit = apb_addr[PCD_APB_ADDR_W-1:COUNT_BLOCK_LSB] == COUNT_BLOCK
      && apb_count_index < COUNT_INDEX_W'(PCD_NUM_EVENTS);

  // Status sources
  always_comb begin
    status_word = '0;
    status_word[PCD_STATUS_IDLE] = ingest_ctrl_idle && table_ctrl_empty && egress_ctrl_empty;
    status_word[PCD_STATUS_SWAP_PENDING] = table_ctrl_swap_pending;
    status_word[PCD_STATUS_SHADOW_BUSY] = table_ctrl_shadow_busy;
    status_word[PCD_STATUS_ACTIVE_VALID] = table_ctrl_active_valid;
    status_word[PCD_STATUS_SHADOW_VALID] = table_ctrl_shadow_valid;
    status_word[PCD_STATUS_VIEW_OPEN] = ingest_ctrl_view_open;
    status_word[PCD_STATUS_ACTIVE_SET] = table_ctrl_active_set;
  end

  // Read multiplexer and address check
  always_comb begin
    apb_local_hit = 1'b1;
    apb_read_data = '0;
    if (apb_count_hit) begin
      apb_read_data[COUNT_W-1:0] = counter_counts[apb_count_index];
    end else begin
      case (apb_addr)
        PCD_REG_ID: apb_read_data = PCD_ID_VALUE;
        PCD_REG_MAX_ROW_LEN: apb_read_data = MAX_ROW_LEN;
        PCD_REG_MAX_PIXELS: apb_read_data = MAX_PIXELS;
        PCD_REG_CTRL: apb_read_data[PCD_CTRL_ENABLE] = enable_q;
        PCD_REG_STATUS: apb_read_data = status_word;
        PCD_REG_ROW_LEN: apb_read_data = PCD_APB_DATA_W'(row_len_q);
        PCD_REG_NUM_ROWS: apb_read_data = PCD_APB_DATA_W'(num_rows_q);
        PCD_REG_RATE_SCALE: apb_read_data = PCD_APB_DATA_W'(rate_scale_q);
        PCD_REG_IRQ_STATUS: apb_read_data = PCD_APB_DATA_W'(irq_status_q);
        PCD_REG_IRQ_ENABLE: apb_read_data = PCD_APB_DATA_W'(irq_enable_q);
        default: apb_local_hit = 1'b0;
      endcase
    end
  end

  // Write the view settings in the completing cycle
  // A header accepted in that same cycle still sees the old values.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (write_valid_s1 && write_addr_s1 == PCD_REG_CTRL) begin
      enable_q <= write_data_s1[PCD_CTRL_ENABLE];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_len_q <= PCD_GEOM_W'(MAX_ROW_LEN);
    end else if (write_valid_s1 && write_addr_s1 == PCD_REG_ROW_LEN) begin
      row_len_q <= write_data_s1[PCD_GEOM_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      num_rows_q <= PCD_GEOM_W'(NUM_ROWS_RESET);
    end else if (write_valid_s1 && write_addr_s1 == PCD_REG_NUM_ROWS) begin
      num_rows_q <= write_data_s1[PCD_GEOM_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_scale_q <= '0;
    end else if (write_valid_s1 && write_addr_s1 == PCD_REG_RATE_SCALE) begin
      rate_scale_q <= write_data_s1[PCD_RATE_SCALE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_valid_s1 && write_addr_s1 == PCD_REG_IRQ_ENABLE) begin
      irq_enable_q <= write_data_s1[PCD_NUM_EVENTS-1:0];
    end
  end

  // Count every refused access with the unit events
  assign refused_event = pready && pslverr;
  assign events = {refused_event, unit_ctrl_events};

  // Set interrupt status from events, clear on write of 1
  // An event that arrives in the cycle of the clearing write sets its bit again.
  assign irq_clear = (write_valid_s1 && write_addr_s1 == PCD_REG_IRQ_STATUS) ?
      write_data_s1[PCD_NUM_EVENTS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | events;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // Count events
  // The counters drop an event of the cycle before a clear and keep one of the clear's own
  // cycle, so a counter written in the cycle of its event reads 1.
  assign counter_clear_valid = write_valid_s1
      && write_addr_s1[PCD_APB_ADDR_W-1:COUNT_BLOCK_LSB] == COUNT_BLOCK;
  assign counter_clear_index = write_addr_s1[COUNT_BLOCK_LSB-1:2];

  vhc_event_counters #(
      .NUM_COUNTERS(PCD_NUM_EVENTS),
      .COUNT_W     (COUNT_W)
  ) u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_pulse (events),
      .event_amount('0),
      .clear_valid (counter_clear_valid),
      .clear_index (counter_clear_index),
      .counts      (counter_counts)
  );

  // Outputs
  assign irq = irq_q;
  assign ctrl_ingest_enable = enable_q;
  assign ctrl_ingest_row_len = row_len_q;
  assign ctrl_ingest_num_rows = num_rows_q;
  assign ctrl_ingest_rate_scale = rate_scale_q;

endmodule
