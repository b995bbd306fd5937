// Pile-up and repair harness

module vhc_pcd_pileup_tb
  import vhc_pcd_pkg::*;
#(
    parameter  int unsigned PIXEL_DEPTH  = 4096,
    localparam int unsigned PIXEL_ADDR_W = $clog2(PIXEL_DEPTH),
    localparam int unsigned IN_ITEM_W    = $bits(pcd_in_item_t),
    localparam int unsigned CP_ITEM_W    = $bits(pcd_cp_item_t),
    localparam int unsigned WRITE_W      = $bits(pcd_curve_word_t),
    localparam int unsigned EVENTS_W     = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                 in_valid,
    input logic [IN_ITEM_W-1:0] in_item,

    input logic                    table_write_pixel,
    input logic                    table_write_curve,
    input logic                    table_write_set,
    input logic [PIXEL_ADDR_W-1:0] table_write_addr,
    input logic [     WRITE_W-1:0] table_write_data,

    output logic                 cp_valid,
    output logic [CP_ITEM_W-1:0] cp_item,
    output logic                 out_valid,
    output logic [CP_ITEM_W-1:0] out_item,
    output logic [ EVENTS_W-1:0] out_events
);

  localparam int unsigned READ_LATENCY = PCD_PIXEL_READ_LATENCY;
  localparam int unsigned CURVE_LATENCY = PCD_CURVE_READ_LATENCY;

  typedef pcd_pixel_entry_t pixel_bank_t[PIXEL_DEPTH];
  typedef pcd_curve_word_t curve_bank_t[PCD_SEGMENTS];

  logic                                 pileup_table_pixel_read;
  logic                                 pileup_table_pixel_set;
  logic             [   PCD_GEOM_W-1:0] pileup_table_pixel_index;
  pcd_pixel_entry_t                     table_pileup_pixel_entry;
  logic                                 pileup_table_curve_read;
  logic                                 pileup_table_curve_set;
  logic             [PCD_SEGMENT_W-1:0] pileup_table_curve_segment;
  pcd_curve_word_t                      table_pileup_curve_word;
  logic                                 pileup_repair_valid;
  pcd_cp_item_t                         pileup_repair_item;
  logic                                 repair_stencil_valid;
  pcd_cp_item_t                         repair_stencil_item;
  logic                                 repair_ctrl_event_bad;
  logic                                 repair_ctrl_event_saturated;
  logic                                 repair_ctrl_event_order;
  logic                                 repair_ctrl_event_range;
  logic                                 repair_ctrl_event_unrecovered;

  // Table arrays, written by the testbench between views
  pixel_bank_t                          pixel_table                   [       PCD_SETS];
  curve_bank_t                          curve_table                   [       PCD_SETS];

  // Read pipelines
  logic             [   READ_LATENCY:1] pixel_due;
  pcd_pixel_entry_t                     pixel_data                    [ 1:READ_LATENCY];
  logic             [  CURVE_LATENCY:1] curve_due;
  pcd_curve_word_t                      curve_data                    [1:CURVE_LATENCY];
  logic             [      WRITE_W-1:0] noise;

  vhc_pcd_pileup u_pileup (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ingest_pileup_valid       (in_valid),
      .ingest_pileup_item        (pcd_in_item_t'(in_item)),
      .pileup_table_pixel_read   (pileup_table_pixel_read),
      .pileup_table_pixel_set    (pileup_table_pixel_set),
      .pileup_table_pixel_index  (pileup_table_pixel_index),
      .table_pileup_pixel_entry  (table_pileup_pixel_entry),
      .pileup_table_curve_read   (pileup_table_curve_read),
      .pileup_table_curve_set    (pileup_table_curve_set),
      .pileup_table_curve_segment(pileup_table_curve_segment),
      .table_pileup_curve_word   (table_pileup_curve_word),
      .pileup_repair_valid       (pileup_repair_valid),
      .pileup_repair_item        (pileup_repair_item)
  );

  vhc_pcd_repair u_repair (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .pileup_repair_valid          (pileup_repair_valid),
      .pileup_repair_item           (pileup_repair_item),
      .repair_stencil_valid         (repair_stencil_valid),
      .repair_stencil_item          (repair_stencil_item),
      .repair_ctrl_event_bad        (repair_ctrl_event_bad),
      .repair_ctrl_event_saturated  (repair_ctrl_event_saturated),
      .repair_ctrl_event_order      (repair_ctrl_event_order),
      .repair_ctrl_event_range      (repair_ctrl_event_range),
      .repair_ctrl_event_unrecovered(repair_ctrl_event_unrecovered)
  );

  // Write the tables
  always_ff @(posedge clk) begin
    if (table_write_pixel) begin
      pixel_table[table_write_set][table_write_addr] <=
          pcd_pixel_entry_t'(table_write_data[PCD_PIXEL_ENTRY_W-1:0]);
    end
    if (table_write_curve) begin
      curve_table[table_write_set][table_write_addr[PCD_SEGMENT_W-1:0]] <= table_write_data;
    end
  end

  // Answer each read exactly three cycles later, with noise in every other cycle
  always_ff @(posedge clk) begin
    noise <= {noise[WRITE_W-2:0], noise[WRITE_W-1] ^ noise[WRITE_W-3]} ^ WRITE_W'(1);
    pixel_due <= {pixel_due[READ_LATENCY-1:1], pileup_table_pixel_read};
    pixel_data[1] <= pixel_table[pileup_table_pixel_set][pileup_table_pixel_index[PIXEL_ADDR_W-1:0]];
    curve_due <= {curve_due[CURVE_LATENCY-1:1], pileup_table_curve_read};
    curve_data[1] <= curve_table[pileup_table_curve_set][pileup_table_curve_segment];
    for (int stage = 2; stage <= READ_LATENCY; stage++) begin
      pixel_data[stage] <= pixel_data[stage-1];
    end
    for (int stage = 2; stage <= CURVE_LATENCY; stage++) begin
      curve_data[stage] <= curve_data[stage-1];
    end
  end

  assign table_pileup_pixel_entry = pixel_due[READ_LATENCY] ? pixel_data[READ_LATENCY]
      : pcd_pixel_entry_t'(noise[PCD_PIXEL_ENTRY_W-1:0]);
  assign table_pileup_curve_word = curve_due[CURVE_LATENCY]
      ? curve_data[CURVE_LATENCY] : pcd_curve_word_t'(noise);

  // Refuse an index beyond the modelled table
  always_ff @(posedge clk) begin
    if (rst_n && pileup_table_pixel_read && int'(pileup_table_pixel_index) >= PIXEL_DEPTH) begin
      $error("vhc_pcd_pileup_tb: pixel index %0d beyond the table", pileup_table_pixel_index);
    end
  end

  // Flatten the outputs
  assign cp_valid = pileup_repair_valid;
  assign cp_item = pileup_repair_item;
  assign out_valid = repair_stencil_valid;
  assign out_item = repair_stencil_item;
  assign out_events = {
    repair_ctrl_event_unrecovered,
    repair_ctrl_event_range,
    repair_ctrl_event_order,
    repair_ctrl_event_saturated,
    repair_ctrl_event_bad
  };

endmodule
