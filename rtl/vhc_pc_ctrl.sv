// Compressor register block

module vhc_pc_ctrl
  import vhc_pc_pkg::*;
#(
    parameter int unsigned MAX_ROW_LEN = 256,
    parameter int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [PC_APB_ADDR_W-1:0] paddr,
    input  logic [PC_APB_DATA_W-1:0] pwdata,
    input  logic [              3:0] pstrb,
    input  logic [              2:0] pprot,
    output logic [PC_APB_DATA_W-1:0] prdata,
    output logic                     pready,
    output logic                     pslverr,

    output logic irq,

    // View settings
    output logic                    ctrl_frame_enable,
    output logic                    ctrl_frame_force_raw,
    output logic [PC_ROW_LEN_W-1:0] ctrl_frame_row_len,

    // Status and events
    input logic                     frame_ctrl_view_open,
    input logic                     frame_ctrl_dropping,
    input logic                     frame_ctrl_idle,
    input logic                     egress_ctrl_empty,
    input logic [PC_NUM_EVENTS-1:0] unit_ctrl_events
);

  localparam int unsigned MAX_ROW_LEN_LIMIT = 2 ** PC_ROW_LEN_W - 1;
  localparam int unsigned MIN_ROW_LEN_LIMIT = 128;
  localparam int unsigned COUNT_W_MIN = 8;
  localparam int unsigned COUNT_W_MAX = 32;
  localparam int unsigned COUNT_INDEX_W = $clog2(PC_NUM_EVENTS);
  localparam int unsigned BUILD_COUNT_W_LSB = 16;

  // COUNT_0 to COUNT_11 sit in a block of 16 words at 0x200
  localparam int unsigned COUNT_BLOCK_LSB = COUNT_INDEX_W + 2;
  localparam int unsigned COUNT_BLOCK_W = PC_APB_ADDR_W - COUNT_BLOCK_LSB;
  localparam logic [COUNT_BLOCK_W-1:0] COUNT_BLOCK = PC_REG_COUNT_BASE[PC_APB_ADDR_W-1:COUNT_BLOCK_LSB];

  // Build register
  localparam logic [PC_APB_DATA_W-1:0] BUILD_VALUE = (COUNT_W << BUILD_COUNT_W_LSB) | MAX_ROW_LEN;

  if (MAX_ROW_LEN < MIN_ROW_LEN_LIMIT || MAX_ROW_LEN > MAX_ROW_LEN_LIMIT) begin : g_row_len_check
    $error("vhc_pc_ctrl: MAX_ROW_LEN must be 128 to 4095");
  end

  if (COUNT_W < COUNT_W_MIN || COUNT_W > COUNT_W_MAX) begin : g_count_w_check
    $error("vhc_pc_ctrl: COUNT_W must be 8 to 32");
  end

  if (PC_REG_COUNT_BASE[COUNT_BLOCK_LSB-1:0] != '0) begin : g_map_check
    $error("vhc_pc_ctrl: the counter block must be aligned to its size");
  end

  logic [PC_APB_ADDR_W-1:0]              apb_addr;
  logic                                  apb_addr_hit;
  logic                                  apb_row_len_refused;
  logic                                  apb_error;
  logic [PC_APB_DATA_W-1:0]              apb_read_data;
  logic                                  apb_count_hit;
  logic [COUNT_INDEX_W-1:0]              apb_count_index;

  logic                                  write_valid_s1;
  logic [PC_APB_ADDR_W-1:0]              write_addr_s1;
  logic [PC_APB_DATA_W-1:0]              write_data_s1;

  logic                                  enable_q;
  logic                                  force_raw_q;
  logic [ PC_ROW_LEN_W-1:0]              row_len_q;
  logic [PC_NUM_EVENTS-1:0]              irq_status_q;
  logic [PC_NUM_EVENTS-1:0]              irq_enable_q;
  logic [PC_NUM_EVENTS-1:0]              irq_clear;
  logic                                  irq_q;
  logic [PC_APB_DATA_W-1:0]              status_word;

  logic                                  counter_clear_valid;
  logic [COUNT_INDEX_W-1:0]              counter_clear_index;
  logic [PC_NUM_EVENTS-1:0][COUNT_W-1:0] counter_counts;

  // Serve the APB4 access
  // Every access completes in its second cycle, so no read waits for a response.
  vhc_apb_port #(
      .ADDR_W(PC_APB_ADDR_W),
      .DATA_W(PC_APB_DATA_W)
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
      // verilator lint_off PINCONNECTEMPTY
      .request_valid       (),
      .request_write_accept(),
      // verilator lint_on PINCONNECTEMPTY
      .request_addr        (apb_addr),
      .request_read_data   (apb_read_data),
      .request_error       (apb_error),
      .request_wait        (1'b0),
      .response_valid      (1'b0),
      .response_read_data  ('0),
      .response_error      (1'b0),
      .write_valid         (write_valid_s1),
      .write_addr          (write_addr_s1),
      .write_data          (write_data_s1)
  );

  // Find the counter block
  assign apb_count_index = apb_addr[COUNT_BLOCK_LSB-1:2];
  assign apb_count_hit = apb_addr[PC_APB_ADDR_W-1:COUNT_BLOCK_LSB] == COUNT_BLOCK
      && apb_count_index < COUNT_INDEX_W'(PC_NUM_EVENTS);

  // Refuse a row length outside 2 to MAX_ROW_LEN, judged on all 32 bits
  assign apb_row_len_refused = pwrite && apb_addr == PC_REG_ROW_LEN
      && (pwdata < PC_ROW_LEN_MIN || pwdata > MAX_ROW_LEN);

  assign apb_error = !apb_addr_hit || apb_row_len_refused;

  // Status sources
  always_comb begin
    status_word = '0;
    status_word[PC_STATUS_VIEW_OPEN] = frame_ctrl_view_open;
    status_word[PC_STATUS_DROPPING] = frame_ctrl_dropping;
    status_word[PC_STATUS_OUTPUT_EMPTY] = egress_ctrl_empty;
    status_word[PC_STATUS_IDLE] = frame_ctrl_idle && egress_ctrl_empty;
  end

  // Read multiplexer and address check
  always_comb begin
    apb_addr_hit  = 1'b1;
    apb_read_data = '0;
    if (apb_count_hit) begin
      apb_read_data[COUNT_W-1:0] = counter_counts[apb_count_index];
    end else begin
      case (apb_addr)
        PC_REG_ID: apb_read_data = PC_ID_VALUE;
        PC_REG_BUILD: apb_read_data = BUILD_VALUE;
        PC_REG_CTRL: begin
          apb_read_data[PC_CTRL_ENABLE] = enable_q;
          apb_read_data[PC_CTRL_FORCE_RAW] = force_raw_q;
        end
        PC_REG_ROW_LEN: apb_read_data = PC_APB_DATA_W'(row_len_q);
        PC_REG_STATUS: apb_read_data = status_word;
        PC_REG_IRQ_STATUS: apb_read_data = PC_APB_DATA_W'(irq_status_q);
        PC_REG_IRQ_ENABLE: apb_read_data = PC_APB_DATA_W'(irq_enable_q);
        default: apb_addr_hit = 1'b0;
      endcase
    end
  end

  // Write the view settings in the completing cycle
  // A header accepted in that same cycle still sees the old values.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      force_raw_q <= 1'b0;
    end else if (write_valid_s1 && write_addr_s1 == PC_REG_CTRL) begin
      enable_q    <= write_data_s1[PC_CTRL_ENABLE];
      force_raw_q <= write_data_s1[PC_CTRL_FORCE_RAW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_len_q <= PC_ROW_LEN_W'(PC_ROW_LEN_RESET);
    end else if (write_valid_s1 && write_addr_s1 == PC_REG_ROW_LEN) begin
      row_len_q <= write_data_s1[PC_ROW_LEN_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_valid_s1 && write_addr_s1 == PC_REG_IRQ_ENABLE) begin
      irq_enable_q <= write_data_s1[PC_NUM_EVENTS-1:0];
    end
  end

  // Set interrupt status from events, clear on write of 1
  // An event that arrives in the cycle of the clearing write sets its bit again.
  assign irq_clear = (write_valid_s1 && write_addr_s1 == PC_REG_IRQ_STATUS) ?
      write_data_s1[PC_NUM_EVENTS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | unit_ctrl_events;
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
  assign counter_clear_valid = write_valid_s1
      && write_addr_s1[PC_APB_ADDR_W-1:COUNT_BLOCK_LSB] == COUNT_BLOCK;
  assign counter_clear_index = write_addr_s1[COUNT_BLOCK_LSB-1:2];

  vhc_event_counters #(
      .NUM_COUNTERS(PC_NUM_EVENTS),
      .COUNT_W     (COUNT_W)
  ) u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_pulse (unit_ctrl_events),
      .event_amount('0),
      .clear_valid (counter_clear_valid),
      .clear_index (counter_clear_index),
      .counts      (counter_counts)
  );

  // Outputs
  assign irq = irq_q;
  assign ctrl_frame_enable = enable_q;
  assign ctrl_frame_force_raw = force_raw_q;
  assign ctrl_frame_row_len = row_len_q;

endmodule
