// Photon-counting table set ownership proof

module pcd_table_fv
  import vhc_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free headers, and free items leaving ingest and the matrix
    input logic header,
    input logic item_in,
    input logic item_in_set,
    input logic item_out,
    input logic item_out_set,

    // Free pile-up reads
    input logic                     pixel_read,
    input logic                     pixel_set,
    input logic [   PCD_GEOM_W-1:0] pixel_index,
    input logic                     curve_read,
    input logic                     curve_set,
    input logic [PCD_SEGMENT_W-1:0] curve_segment,

    // Free register requests, one at a time
    input logic               request_valid,
    input pcd_table_request_t request
);

  localparam int unsigned MAX_PIXELS = 16;

  // Every item in flight sits before the stencil's input FIFO (credit A), in the stencil's rows,
  // or after it (credit B), as the table unit sizes its counts
  localparam int unsigned IN_FLIGHT_MAX = MAX_PIXELS + PCD_STENCIL_FIFO_DEPTH + PCD_OUT_FIFO_DEPTH;
  localparam int unsigned COUNT_W = $clog2(IN_FLIGHT_MAX + 1);
  localparam int unsigned HOLD_W = 2;

  logic                             header_set;
  logic                             header_set_valid;
  logic                             response_valid;
  logic                             swap_pending;
  logic                             shadow_busy;
  logic                             active_set;

  logic                             reset_done = 1'b0;
  logic [PCD_SETS-1:0][COUNT_W-1:0] count;
  logic                             view_set;
  logic                             previous_set;
  logic [  HOLD_W-1:0]              previous_hold;
  logic                             outstanding;
  logic                             response_before;
  logic [PCD_SETS-1:0]              in_use;
  logic [PCD_SETS-1:0]              port_touch;
  logic                             coef_read;

  vhc_pcd_table #(
      .MAX_PIXELS(MAX_PIXELS)
  ) u_table (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ingest_table_header       (header),
      .table_ingest_set          (header_set),
      .table_ingest_set_valid    (header_set_valid),
      .ingest_table_item_valid   (item_in),
      .ingest_table_item_set     (item_in_set),
      .matrix_table_item_valid   (item_out),
      .matrix_table_item_set     (item_out_set),
      .pileup_table_pixel_read   (pixel_read),
      .pileup_table_pixel_set    (pixel_set),
      .pileup_table_pixel_index  (pixel_index),
      .table_pileup_pixel_entry  (),
      .pileup_table_curve_read   (curve_read),
      .pileup_table_curve_set    (curve_set),
      .pileup_table_curve_segment(curve_segment),
      .table_pileup_curve_word   (),
      .table_matrix_coefs        (),
      .table_egress_table_id     (),
      .ctrl_table_request_valid  (request_valid),
      .ctrl_table_request        (request),
      .table_ctrl_response_valid (response_valid),
      .table_ctrl_rdata          (),
      .table_ctrl_error          (),
      .table_ctrl_swap_pending   (swap_pending),
      .table_ctrl_shadow_busy    (shadow_busy),
      .table_ctrl_active_valid   (),
      .table_ctrl_shadow_valid   (),
      .table_ctrl_active_set     (active_set),
      .table_ctrl_empty          (),
      .table_ctrl_event_swap     ()
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done <= 1'b1;
  end

  always_comb begin
    assume (reset_done || !rst_n);
  end

  // Follow the set of the open view and of the view before it
  // Items of the earlier view can leave ingest up to three cycles after the next header.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_set      <= 1'b0;
      previous_set  <= 1'b0;
      previous_hold <= '0;
    end else if (header) begin
      view_set      <= header_set;
      previous_set  <= view_set;
      previous_hold <= HOLD_W'(PCD_INGEST_LATENCY_MAX);
    end else if (previous_hold != '0) begin
      previous_hold <= previous_hold - 1'b1;
    end
  end

  // Count the items in flight per set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int set = 0; set < PCD_SETS; set++) begin
        count[set] <= count[set] + COUNT_W'(item_in && (item_in_set == 1'(set)))
            - COUNT_W'(item_out && (item_out_set == 1'(set)));
      end
    end
  end

  // Name sets in use: the open view's, the view before it for three cycles, and every set an
  // item in flight names
  for (genvar set = 0; set < PCD_SETS; set++) begin : g_in_use
    assign in_use[set] = (count[set] != '0)
        || (view_set == 1'(set))
        || (header && (header_set == 1'(set)))
        || ((previous_hold != '0) && (previous_set == 1'(set)));
  end

  // Items name the set of their view, leave the matrix only once counted, and never exceed
  // what the credits allow. Pile-up reads only the set of an item in flight or entering.
  always_comb begin
    if (item_in) begin
      assume ((item_in_set == view_set) || ((previous_hold != '0) && (item_in_set == previous_set)));
      assume (count[item_in_set] < COUNT_W'(IN_FLIGHT_MAX));
    end
    if (item_out) begin
      assume (count[item_out_set] != '0);
    end
    if (pixel_read) begin
      assume ((count[pixel_set] != '0) || (item_in && (item_in_set == pixel_set)));
    end
    if (curve_read) begin
      assume (count[curve_set] != '0);
    end
  end

  // Send a request only after the last one has completed
  // The register block completes an access in the cycle after its response, and its next
  // access starts in a later cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding     <= 1'b0;
      response_before <= 1'b0;
    end else begin
      response_before <= response_valid;
      if (request_valid) begin
        outstanding <= 1'b1;
      end else if (response_valid) begin
        outstanding <= 1'b0;
      end
    end
  end

  always_comb begin
    assume (!request_valid || (!outstanding && !response_before));
  end

  // Name every access of the port to a set: bank reads and writes, coefficient reads and
  // writes, and writes of the identifier and the valid bit
  assign coef_read = u_table.u_port.data_access_s1 && !u_table.u_port.request_s1.write
      && (u_table.u_port.table_sel == PCD_TABLE_COEF);

  for (genvar set = 0; set < PCD_SETS; set++) begin : g_touch
    assign port_touch[set] = u_table.pixel_port_access[set] || u_table.curve_port_access[set]
        || ((u_table.port_coef_write || coef_read || u_table.port_id_write
        || u_table.port_valid_write) && (u_table.port_set == 1'(set)));
  end

  // No bank named by an item in flight is written or read by the port
  always_comb begin
    if (rst_n) begin
      assert ((port_touch & in_use) == '0);
      assert (!(pixel_read && u_table.pixel_port_access[pixel_set]));
      assert (!(curve_read && u_table.curve_port_access[curve_set]));
    end
  end

  // The unit's counts and busy flag match the items in flight
  always_comb begin
    if (rst_n) begin
      assert (u_table.in_flight == count);
      assert (view_set == active_set);
      assert (!swap_pending || !shadow_busy);
      assert (!((count[!active_set] != '0) && !shadow_busy));
    end
  end

endmodule
