// Photon-counting table sets

module vhc_pcd_table
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned MAX_PIXELS = 16384
) (
    input logic clk,
    input logic rst_n,

    input  logic ingest_table_header,
    output logic table_ingest_set,
    output logic table_ingest_set_valid,
    input  logic ingest_table_item_valid,
    input  logic ingest_table_item_set,
    input  logic matrix_table_item_valid,
    input  logic matrix_table_item_set,

    input  logic                                                 pileup_table_pixel_read,
    input  logic                                                 pileup_table_pixel_set,
    // Only the bits below MAX_PIXELS address the pixel table
    // verilator lint_off UNUSEDSIGNAL
    input  logic             [   PCD_GEOM_W-1:0]                 pileup_table_pixel_index,
    // verilator lint_on UNUSEDSIGNAL
    output pcd_pixel_entry_t                                     table_pileup_pixel_entry,
    input  logic                                                 pileup_table_curve_read,
    input  logic                                                 pileup_table_curve_set,
    input  logic             [PCD_SEGMENT_W-1:0]                 pileup_table_curve_segment,
    output pcd_curve_word_t                                      table_pileup_curve_word,
    output pcd_coef_set_t    [     PCD_SETS-1:0]                 table_matrix_coefs,
    output logic             [     PCD_SETS-1:0][PCD_WORD_W-1:0] table_egress_table_id,

    input  logic                                    ctrl_table_request_valid,
    input  pcd_table_request_t                      ctrl_table_request,
    output logic                                    table_ctrl_response_valid,
    output logic               [PCD_APB_DATA_W-1:0] table_ctrl_rdata,
    output logic                                    table_ctrl_error,
    output logic                                    table_ctrl_swap_pending,
    output logic                                    table_ctrl_shadow_busy,
    output logic                                    table_ctrl_active_valid,
    output logic                                    table_ctrl_shadow_valid,
    output logic                                    table_ctrl_active_set,
    output logic                                    table_ctrl_empty,
    output logic                                    table_ctrl_event_swap
);

  // Two pixel entries share one bank word, which halves the number of bank macros
  localparam int unsigned PIXEL_INDEX_W = $clog2(MAX_PIXELS);
  localparam int unsigned PIXEL_WORD_ADDR_W = PIXEL_INDEX_W - 1;
  localparam int unsigned PIXEL_WORDS = MAX_PIXELS / 2;
  localparam int unsigned PIXEL_WORD_W = 2 * PCD_PIXEL_ENTRY_W;
  localparam int unsigned COEF_INDEX_W = $clog2(PCD_COEFS);

  // Every item in flight sits in the pile-up and repair pipelines or the stencil input FIFO
  // (credit A), in the stencil's rows, or in the matrix (credit B)
  localparam int unsigned IN_FLIGHT_MAX = MAX_PIXELS + PCD_STENCIL_FIFO_DEPTH + PCD_OUT_FIFO_DEPTH;
  localparam int unsigned IN_FLIGHT_W = $clog2(IN_FLIGHT_MAX + 1);
  localparam int unsigned HOLD_W = $clog2(PCD_SWAP_HOLD + 1);

  if (MAX_PIXELS < 16 || MAX_PIXELS > 65536 || 2 ** PIXEL_INDEX_W != MAX_PIXELS)
  begin : g_pixels_check
    $error("vhc_pcd_table: MAX_PIXELS must be a power of two from 16 to 65536");
  end

  if (PCD_PIXEL_READ_LATENCY != 3 || PCD_CURVE_READ_LATENCY != 3) begin : g_latency_check
    $error("vhc_pcd_table: the read pipelines give a latency of three cycles");
  end

  // Set state
  logic                                                      active_set;
  logic                                                      shadow_set;
  logic            [         PCD_SETS-1:0]                   set_valid;
  logic                                                      swap_pending;
  logic                                                      swap_take;
  logic            [           HOLD_W-1:0]                   swap_hold;
  logic                                                      shadow_busy;
  logic            [         PCD_SETS-1:0][ IN_FLIGHT_W-1:0] in_flight;
  logic            [         PCD_SETS-1:0]                   in_flight_add;
  logic            [         PCD_SETS-1:0]                   in_flight_remove;
  logic            [         PCD_SETS-1:0][  PCD_WORD_W-1:0] table_ids;
  logic            [        PCD_COEFS-1:0][  PCD_COEF_W-1:0] coef_words         [PCD_SETS];

  // Register port commands
  logic                                                      port_set;
  logic                                                      port_swap_request;
  logic                                                      port_valid_write;
  logic                                                      port_valid_value;
  logic                                                      port_id_write;
  logic            [       PCD_WORD_W-1:0]                   port_id_value;
  logic                                                      port_coef_write;
  logic            [     COEF_INDEX_W-1:0]                   port_coef_index;
  pcd_coef_t                                                 port_coef_value;
  logic                                                      port_pixel_enable;
  logic                                                      port_pixel_write;
  logic                                                      port_pixel_set;
  logic            [PIXEL_WORD_ADDR_W-1:0]                   port_pixel_address;
  logic            [     PIXEL_WORD_W-1:0]                   port_pixel_wdata;
  logic                                                      port_curve_enable;
  logic                                                      port_curve_write;
  logic            [    PCD_SEGMENT_W-1:0]                   port_curve_segment;
  pcd_curve_word_t                                           port_curve_wdata;

  // Banks
  logic            [         PCD_SETS-1:0]                   pixel_pileup_read;
  logic            [         PCD_SETS-1:0]                   pixel_port_access;
  logic            [         PCD_SETS-1:0]                   pixel_bank_enable;
  logic            [         PCD_SETS-1:0]                   pixel_bank_write;
  logic            [PIXEL_WORD_ADDR_W-1:0]                   pixel_bank_address [PCD_SETS];
  logic            [         PCD_SETS-1:0][PIXEL_WORD_W-1:0] pixel_bank_rdata;
  logic            [         PCD_SETS-1:0]                   curve_pileup_read;
  logic            [         PCD_SETS-1:0]                   curve_port_access;
  logic            [         PCD_SETS-1:0]                   curve_bank_enable;
  logic            [         PCD_SETS-1:0]                   curve_bank_write;
  logic            [    PCD_SEGMENT_W-1:0]                   curve_bank_address [PCD_SETS];
  pcd_curve_word_t [         PCD_SETS-1:0]                   curve_bank_rdata;

  // Pile-up read pipelines
  logic                                                      pixel_read_s1;
  logic                                                      pixel_read_s2;
  logic                                                      pixel_set_s1;
  logic                                                      pixel_set_s2;
  logic                                                      pixel_half_s1;
  logic                                                      pixel_half_s2;
  logic            [     PIXEL_WORD_W-1:0]                   pixel_word_s2;
  logic                                                      curve_read_s1;
  logic                                                      curve_read_s2;
  logic                                                      curve_set_s1;
  logic                                                      curve_set_s2;

  // Take a pending swap at a header
  assign shadow_set = !active_set;
  assign swap_take  = ingest_table_header && swap_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_set <= 1'b0;
    end else if (swap_take) begin
      active_set <= shadow_set;
    end
  end

  // Hold a swap request until a header takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pending <= 1'b0;
    end else if (swap_take) begin
      swap_pending <= 1'b0;
    end else if (port_swap_request) begin
      swap_pending <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_ctrl_event_swap <= 1'b0;
    end else begin
      table_ctrl_event_swap <= swap_take;
    end
  end

  // Name the set of the header
  assign table_ingest_set = swap_pending ? shadow_set : active_set;
  assign table_ingest_set_valid = set_valid[table_ingest_set];

  // Hold the old set busy after a swap
  // Items of the old set can still leave ingest up to three cycles after the header that takes
  // the swap, before the in-flight count sees them, so the hold covers those cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_hold <= '0;
    end else if (swap_take) begin
      swap_hold <= HOLD_W'(PCD_SWAP_HOLD);
    end else if (swap_hold != '0) begin
      swap_hold <= swap_hold - 1'b1;
    end
  end

  // Count items in flight per set
  for (genvar set = 0; set < PCD_SETS; set++) begin : g_in_flight
    assign in_flight_add[set] = ingest_table_item_valid && (ingest_table_item_set == 1'(set));
    assign in_flight_remove[set] = matrix_table_item_valid && (matrix_table_item_set == 1'(set));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_flight[set] <= '0;
      end else if (in_flight_add[set] && !in_flight_remove[set]) begin
        in_flight[set] <= in_flight[set] + 1'b1;
      end else if (in_flight_remove[set] && !in_flight_add[set]) begin
        in_flight[set] <= in_flight[set] - 1'b1;
      end
    end
  end

  assign shadow_busy = (swap_hold != '0) || (in_flight[shadow_set] != '0);

  // Keep valid bits
  for (genvar set = 0; set < PCD_SETS; set++) begin : g_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        set_valid[set] <= 1'b0;
      end else if (port_valid_write && (port_set == 1'(set))) begin
        set_valid[set] <= port_valid_value;
      end
    end
  end

  // Keep table identifiers
  for (genvar set = 0; set < PCD_SETS; set++) begin : g_table_id
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_ids[set] <= '0;
      end else if (port_id_write && (port_set == 1'(set))) begin
        table_ids[set] <= port_id_value;
      end
    end
  end

  // Keep coefficient sets
  // Coefficients are table contents, which a reset leaves as they are.
  for (genvar set = 0; set < PCD_SETS; set++) begin : g_coef
    always_ff @(posedge clk) begin
      if (port_coef_write && (port_set == 1'(set))) begin
        coef_words[set][port_coef_index] <= port_coef_value;
      end
    end

    assign table_matrix_coefs[set] = pcd_coef_set_t'(coef_words[set]);
  end

  assign table_egress_table_id = table_ids;

  // Report status
  assign table_ctrl_swap_pending = swap_pending;
  assign table_ctrl_shadow_busy = shadow_busy;
  assign table_ctrl_active_valid = set_valid[active_set];
  assign table_ctrl_shadow_valid = set_valid[shadow_set];
  assign table_ctrl_active_set = active_set;
  assign table_ctrl_empty = (in_flight == '0);

  // Serve register requests
  vhc_pcd_table_port #(
      .MAX_PIXELS(MAX_PIXELS)
  ) u_port (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_table_request_valid (ctrl_table_request_valid),
      .ctrl_table_request       (ctrl_table_request),
      .table_ctrl_response_valid(table_ctrl_response_valid),
      .table_ctrl_rdata         (table_ctrl_rdata),
      .table_ctrl_error         (table_ctrl_error),
      .active_set               (active_set),
      .swap_pending             (swap_pending),
      .shadow_busy              (shadow_busy),
      .set_valid                (set_valid),
      .table_ids                (table_ids),
      .coef_sets                (table_matrix_coefs),
      .pixel_bank_rdata         (pixel_bank_rdata),
      .curve_bank_rdata         (curve_bank_rdata),
      .port_set                 (port_set),
      .port_swap_request        (port_swap_request),
      .port_valid_write         (port_valid_write),
      .port_valid_value         (port_valid_value),
      .port_id_write            (port_id_write),
      .port_id_value            (port_id_value),
      .port_coef_write          (port_coef_write),
      .port_coef_index          (port_coef_index),
      .port_coef_value          (port_coef_value),
      .port_pixel_enable        (port_pixel_enable),
      .port_pixel_write         (port_pixel_write),
      .port_pixel_set           (port_pixel_set),
      .port_pixel_address       (port_pixel_address),
      .port_pixel_wdata         (port_pixel_wdata),
      .port_curve_enable        (port_curve_enable),
      .port_curve_write         (port_curve_write),
      .port_curve_segment       (port_curve_segment),
      .port_curve_wdata         (port_curve_wdata)
  );

  // Share each bank between pile-up reads and the port
  // The port reaches only a set that no item in flight names, so it never meets a pile-up read
  // of the same bank. Pile-up reads still win, because they must never wait.
  for (genvar set = 0; set < PCD_SETS; set++) begin : g_bank
    assign pixel_pileup_read[set] = pileup_table_pixel_read && (pileup_table_pixel_set == 1'(set));
    assign pixel_port_access[set] = port_pixel_enable && (port_pixel_set == 1'(set));
    assign pixel_bank_enable[set] = pixel_pileup_read[set] || pixel_port_access[set];
    assign pixel_bank_write[set] = !pixel_pileup_read[set] && port_pixel_write;
    assign pixel_bank_address[set] = pixel_pileup_read[set]
        ? pileup_table_pixel_index[PIXEL_INDEX_W-1:1] : port_pixel_address;

    assign curve_pileup_read[set] = pileup_table_curve_read && (pileup_table_curve_set == 1'(set));
    assign curve_port_access[set] = port_curve_enable && (port_set == 1'(set));
    assign curve_bank_enable[set] = curve_pileup_read[set] || curve_port_access[set];
    assign curve_bank_write[set] = !curve_pileup_read[set] && port_curve_write;
    assign curve_bank_address[set] = curve_pileup_read[set]
        ? pileup_table_curve_segment : port_curve_segment;

    vhc_ram_sp #(
        .DEPTH(PIXEL_WORDS),
        .WIDTH(PIXEL_WORD_W)
    ) u_pixel_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (pixel_bank_enable[set]),
        .we   (pixel_bank_write[set]),
        .addr (pixel_bank_address[set]),
        .wdata(port_pixel_wdata),
        .rdata(pixel_bank_rdata[set])
    );

    vhc_ram_sp #(
        .DEPTH(PCD_SEGMENTS),
        .WIDTH(PCD_CURVE_WORD_W)
    ) u_curve_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (curve_bank_enable[set]),
        .we   (curve_bank_write[set]),
        .addr (curve_bank_address[set]),
        .wdata(port_curve_wdata),
        .rdata(curve_bank_rdata[set])
    );
  end

  // Follow pile-up pixel reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixel_read_s1 <= 1'b0;
      pixel_read_s2 <= 1'b0;
    end else begin
      pixel_read_s1 <= pileup_table_pixel_read;
      pixel_read_s2 <= pixel_read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pileup_table_pixel_read) begin
      pixel_set_s1  <= pileup_table_pixel_set;
      pixel_half_s1 <= pileup_table_pixel_index[0];
    end
  end

  always_ff @(posedge clk) begin
    if (pixel_read_s1) begin
      pixel_set_s2  <= pixel_set_s1;
      pixel_half_s2 <= pixel_half_s1;
    end
  end

  // Register the pixel entry
  assign pixel_word_s2 = pixel_bank_rdata[pixel_set_s2];

  always_ff @(posedge clk) begin
    if (pixel_read_s2) begin
      table_pileup_pixel_entry <= pixel_half_s2 ? pixel_word_s2[PIXEL_WORD_W-1:PCD_PIXEL_ENTRY_W]
          : pixel_word_s2[PCD_PIXEL_ENTRY_W-1:0];
    end
  end

  // Follow pile-up curve reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      curve_read_s1 <= 1'b0;
      curve_read_s2 <= 1'b0;
    end else begin
      curve_read_s1 <= pileup_table_curve_read;
      curve_read_s2 <= curve_read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (pileup_table_curve_read) begin
      curve_set_s1 <= pileup_table_curve_set;
    end
  end

  always_ff @(posedge clk) begin
    if (curve_read_s1) begin
      curve_set_s2 <= curve_set_s1;
    end
  end

  // Register the curve word
  always_ff @(posedge clk) begin
    if (curve_read_s2) begin
      table_pileup_curve_word <= curve_bank_rdata[curve_set_s2];
    end
  end

endmodule
