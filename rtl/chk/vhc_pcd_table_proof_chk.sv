// Photon-counting table set ownership proof checker

module vhc_pcd_table_proof_chk
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned IN_FLIGHT_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic ingest_table_header,
    input logic table_ingest_set,
    input logic ingest_table_item_valid,
    input logic ingest_table_item_set,
    input logic matrix_table_item_valid,
    input logic matrix_table_item_set,
    input logic pileup_table_pixel_read,
    input logic pileup_table_pixel_set,
    input logic pileup_table_curve_read,
    input logic pileup_table_curve_set,
    input logic ctrl_table_request_valid,
    input logic table_ctrl_response_valid,
    input logic table_ctrl_swap_pending,
    input logic table_ctrl_shadow_busy,
    input logic table_ctrl_active_set,

    input logic [PCD_SETS-1:0][IN_FLIGHT_W-1:0] in_flight,
    input logic [PCD_SETS-1:0]                  pixel_port_access,
    input logic [PCD_SETS-1:0]                  curve_port_access,
    input logic                                 port_set,
    input logic                                 port_coef_write,
    input logic                                 port_id_write,
    input logic                                 port_valid_write,
    input logic                                 port_data_access,
    input logic                                 port_data_write,
    input logic [         1:0]                  port_table_sel
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned HOLD_W = 2;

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

  logic [PCD_SETS-1:0][COUNT_W-1:0] count;
  logic                             view_set;
  logic                             previous_set;
  logic [  HOLD_W-1:0]              previous_hold;
  logic                             outstanding;
  logic                             response_before;
  logic [PCD_SETS-1:0]              in_use;
  logic [PCD_SETS-1:0]              port_touch;
  logic                             coef_read;

  // Follow the set of the open view and of the view before it
  // Items of the earlier view can leave ingest up to three cycles after the next header.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_set      <= 1'b0;
      previous_set  <= 1'b0;
      previous_hold <= '0;
    end else if (ingest_table_header) begin
      view_set      <= table_ingest_set;
      previous_set  <= view_set;
      previous_hold <= HOLD_W'(PCD_INGEST_LATENCY_MAX);
    end else if (previous_hold != '0) begin
      previous_hold <= previous_hold - 1'b1;
    end
  end

  // Count the items in flight per set
  for (genvar set = 0; set < PCD_SETS; set++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count[set] <= '0;
      end else begin
        count[set] <= count[set]
            + COUNT_W'(ingest_table_item_valid && (ingest_table_item_set == 1'(set)))
            - COUNT_W'(matrix_table_item_valid && (matrix_table_item_set == 1'(set)));
      end
    end
  end

  // Follow the request awaiting its response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding     <= 1'b0;
      response_before <= 1'b0;
    end else begin
      response_before <= table_ctrl_response_valid;
      if (ctrl_table_request_valid) begin
        outstanding <= 1'b1;
      end else if (table_ctrl_response_valid) begin
        outstanding <= 1'b0;
      end
    end
  end

  // Name sets in use and every access of the port to a set
  assign coef_read = port_data_access && !port_data_write && (port_table_sel == PCD_TABLE_COEF);

  for (genvar set = 0; set < PCD_SETS; set++) begin : g_in_use
    assign in_use[set] = (count[set] != '0)
        || (view_set == 1'(set))
        || (ingest_table_header && (table_ingest_set == 1'(set)))
        || ((previous_hold != '0) && (previous_set == 1'(set)));

    assign port_touch[set] = pixel_port_access[set] || curve_port_access[set]
        || ((port_coef_write || coef_read || port_id_write || port_valid_write)
        && (port_set == 1'(set)));
  end

  // The environment keeps to the proof's assumptions
  items_name_their_view :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_table_item_valid |-> ingest_table_item_set == view_set
      || (previous_hold != '0 && ingest_table_item_set == previous_set));

  items_leave_once_counted :
  assert property (@(posedge clk) disable iff (checks_off)
      matrix_table_item_valid |-> count[matrix_table_item_set] != '0);

  // Pile-up reads the pixel table in the cycle that ingest hands the item over, before the
  // count includes it, so after an idle link the reading item can be its set's only one.
  pixel_reads_name_sets_in_flight :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_table_pixel_read |-> count[pileup_table_pixel_set] != '0
      || (ingest_table_item_valid && ingest_table_item_set == pileup_table_pixel_set));

  curve_reads_name_sets_in_flight :
  assert property (@(posedge clk) disable iff (checks_off)
      pileup_table_curve_read |-> count[pileup_table_curve_set] != '0);

  requests_after_completion :
  assert property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid |-> !outstanding && !response_before);

  // No bank named by an item in flight is written or read by the port
  port_avoids_sets_in_use :
  assert property (@(posedge clk) disable iff (checks_off) (port_touch & in_use) == '0);

  port_avoids_pileup_reads :
  assert property (@(posedge clk) disable iff (checks_off)
      !(pileup_table_pixel_read && pixel_port_access[pileup_table_pixel_set])
      && !(pileup_table_curve_read && curve_port_access[pileup_table_curve_set]));

  // The unit's counts and busy flag match the items in flight
  counts_match :
  assert property (@(posedge clk) disable iff (checks_off)
      COUNT_W'(in_flight[0]) == count[0] && COUNT_W'(in_flight[1]) == count[1]);

  view_on_active_set :
  assert property (@(posedge clk) disable iff (checks_off) view_set == table_ctrl_active_set);

  pending_never_busy :
  assert property (@(posedge clk) disable iff (checks_off)
      !(table_ctrl_swap_pending && table_ctrl_shadow_busy));

  busy_while_shadow_in_flight :
  assert property (@(posedge clk) disable iff (checks_off)
      count[!table_ctrl_active_set] != '0 |-> table_ctrl_shadow_busy);

endmodule
