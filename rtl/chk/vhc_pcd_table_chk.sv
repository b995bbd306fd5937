// Photon-counting table sets checker

module vhc_pcd_table_chk
  import vhc_pcd_pkg::*;
#(
    parameter int unsigned MAX_PIXELS  = 16384,
    parameter int unsigned IN_FLIGHT_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic ingest_table_header,
    input logic table_ingest_set,
    input logic table_ingest_set_valid,
    input logic ingest_table_item_valid,
    input logic ingest_table_item_set,
    input logic matrix_table_item_valid,
    input logic matrix_table_item_set,
    input logic pileup_table_pixel_read,
    input logic pileup_table_pixel_set,
    input logic pileup_table_curve_read,
    input logic pileup_table_curve_set,

    input logic                                          ctrl_table_request_valid,
    input pcd_table_request_t                            ctrl_table_request,
    input logic                                          table_ctrl_response_valid,
    input logic               [PCD_APB_DATA_W-1:0]       table_ctrl_rdata,
    input logic                                          table_ctrl_error,
    input logic                                          table_ctrl_swap_pending,
    input logic                                          table_ctrl_shadow_busy,
    input logic                                          table_ctrl_active_valid,
    input logic                                          table_ctrl_shadow_valid,
    input logic                                          table_ctrl_active_set,
    input logic                                          table_ctrl_empty,
    input logic                                          table_ctrl_event_swap,
    input logic               [      PCD_SETS-1:0][31:0] table_egress_table_id,

    input logic [PCD_SETS-1:0]                  set_valid,
    input logic [PCD_SETS-1:0][IN_FLIGHT_W-1:0] in_flight,
    input logic [PCD_SETS-1:0]                  pixel_pileup_read,
    input logic [PCD_SETS-1:0]                  pixel_port_access,
    input logic [PCD_SETS-1:0]                  pixel_bank_enable,
    input logic [PCD_SETS-1:0]                  pixel_bank_write,
    input logic [PCD_SETS-1:0]                  curve_pileup_read,
    input logic [PCD_SETS-1:0]                  curve_port_access,
    input logic [PCD_SETS-1:0]                  curve_bank_enable,
    input logic [PCD_SETS-1:0]                  curve_bank_write,
    input logic                                 port_set,
    input logic                                 port_id_write,
    input logic                                 port_coef_write,
    input logic                                 port_valid_write,
    input logic                                 port_swap_request
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned HOLD_W = 4;

  typedef enum logic [2:0] {
    CHECK_TABLE_ID,
    CHECK_ACTIVE_TABLE_ID,
    CHECK_SWAP,
    CHECK_TABLE_SEL,
    CHECK_TABLE_ADDR,
    CHECK_TABLE_DATA,
    CHECK_TABLE_VALID,
    CHECK_OTHER
  } check_target_e;

  // Request as the checker expects it to be answered
  typedef struct packed {
    check_target_e             target;
    logic                      write;
    logic [PCD_APB_DATA_W-1:0] wdata;
    logic                      error;
    logic                      rdata_known;
    logic [PCD_APB_DATA_W-1:0] rdata;
  } outstanding_t;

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

  logic                                      active_set;
  logic                                      shadow_set;
  logic                                      swap_taken;
  logic          [PCD_SETS-1:0][COUNT_W-1:0] count;
  logic                                      view_set;
  logic                                      previous_set;
  logic          [  HOLD_W-1:0]              previous_hold;
  logic          [  HOLD_W-1:0]              swap_hold;
  logic          [PCD_SETS-1:0]              in_use;
  logic          [PCD_SETS-1:0]              port_touch;
  check_target_e                             request_target;
  logic                                      blocked;
  logic                                      address_in_range;
  logic                                      expect_error;
  logic                                      request_write;
  logic                                      data_access;
  outstanding_t                              request_expected;
  logic                                      outstanding;
  outstanding_t                              outstanding_request;
  logic          [   AGE_W-1:0]              outstanding_age;
  logic          [         1:0]              model_sel;
  logic          [        15:0]              model_addr;

  assign active_set = table_ctrl_active_set;
  assign shadow_set = !active_set;
  assign swap_taken = ingest_table_header && table_ctrl_swap_pending;

  // Count items in flight per set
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_hold <= '0;
    end else if (swap_taken) begin
      swap_hold <= HOLD_W'(PCD_SWAP_HOLD);
    end else if (swap_hold != '0) begin
      swap_hold <= swap_hold - 1'b1;
    end
  end

  // Mark sets that an item in flight names
  for (genvar set = 0; set < PCD_SETS; set++) begin : g_in_use
    assign in_use[set] = (count[set] != '0)
        || (ingest_table_item_valid && (ingest_table_item_set == 1'(set)))
        || (view_set == 1'(set))
        || (ingest_table_header && (table_ingest_set == 1'(set)))
        || ((previous_hold != '0) && (previous_set == 1'(set)));

    assign port_touch[set] = pixel_port_access[set] || curve_port_access[set]
        || ((port_id_write || port_coef_write || port_valid_write) && (port_set == 1'(set)));
  end

  // Classify each request
  always_comb begin
    case (ctrl_table_request.addr[PCD_APB_ADDR_W-1:2])
      PCD_REG_TABLE_ID[PCD_APB_ADDR_W-1:2]: request_target = CHECK_TABLE_ID;
      PCD_REG_ACTIVE_TABLE_ID[PCD_APB_ADDR_W-1:2]: request_target = CHECK_ACTIVE_TABLE_ID;
      PCD_REG_SWAP[PCD_APB_ADDR_W-1:2]: request_target = CHECK_SWAP;
      PCD_REG_TABLE_SEL[PCD_APB_ADDR_W-1:2]: request_target = CHECK_TABLE_SEL;
      PCD_REG_TABLE_ADDR[PCD_APB_ADDR_W-1:2]: request_target = CHECK_TABLE_ADDR;
      PCD_REG_TABLE_DATA[PCD_APB_ADDR_W-1:2]: request_target = CHECK_TABLE_DATA;
      PCD_REG_TABLE_VALID[PCD_APB_ADDR_W-1:2]: request_target = CHECK_TABLE_VALID;
      default: request_target = CHECK_OTHER;
    endcase
  end

  always_comb begin
    case (model_sel)
      2'd0:    address_in_range = 32'(model_addr) < MAX_PIXELS;
      2'd1:    address_in_range = 32'(model_addr) < PCD_CURVE_WORDS;
      2'd2:    address_in_range = 32'(model_addr) < PCD_COEFS;
      default: address_in_range = 1'b0;
    endcase
  end

  assign blocked = table_ctrl_shadow_busy || table_ctrl_swap_pending;
  assign request_write = ctrl_table_request.write;

  always_comb begin
    case (request_target)
      CHECK_TABLE_ID: expect_error = request_write && blocked;
      CHECK_SWAP:
      expect_error = request_write && ctrl_table_request.wdata[0]
          && (!table_ctrl_shadow_valid || table_ctrl_shadow_busy);
      CHECK_TABLE_SEL: expect_error = request_write && (ctrl_table_request.wdata[1:0] == 2'd3);
      CHECK_TABLE_DATA: expect_error = blocked || !address_in_range;
      CHECK_TABLE_VALID: expect_error = request_write && blocked;
      CHECK_OTHER: expect_error = 1'b1;
      default: expect_error = 1'b0;
    endcase
  end

  assign data_access = ctrl_table_request_valid && (request_target == CHECK_TABLE_DATA)
      && !expect_error;

  // Expect read data that the checker can tell
  always_comb begin
    request_expected = '0;
    request_expected.target = request_target;
    request_expected.write = request_write;
    request_expected.wdata = ctrl_table_request.wdata;
    request_expected.error = expect_error;
    request_expected.rdata_known = !request_write && !expect_error
        && (request_target != CHECK_TABLE_DATA);
    case (request_target)
      CHECK_TABLE_ID:        request_expected.rdata = table_egress_table_id[shadow_set];
      CHECK_ACTIVE_TABLE_ID: request_expected.rdata = table_egress_table_id[active_set];
      CHECK_TABLE_SEL:       request_expected.rdata = 32'(model_sel);
      CHECK_TABLE_ADDR:      request_expected.rdata = 32'(model_addr);
      CHECK_TABLE_VALID:     request_expected.rdata = 32'(table_ctrl_shadow_valid);
      default:               request_expected.rdata = '0;
    endcase
  end

  // Track the request awaiting its response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding     <= 1'b0;
      outstanding_age <= '0;
    end else if (ctrl_table_request_valid) begin
      outstanding     <= 1'b1;
      outstanding_age <= AGE_W'(1);
    end else if (table_ctrl_response_valid) begin
      outstanding     <= 1'b0;
      outstanding_age <= '0;
    end else if (outstanding && (outstanding_age != '1)) begin
      outstanding_age <= outstanding_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_table_request_valid) begin
      outstanding_request <= request_expected;
    end
  end

  // Follow the selection and address as software sees them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_sel  <= '0;
      model_addr <= '0;
    end else if (table_ctrl_response_valid && outstanding && !outstanding_request.error) begin
      if (outstanding_request.write && outstanding_request.target == CHECK_TABLE_SEL) begin
        model_sel <= outstanding_request.wdata[1:0];
      end
      if (outstanding_request.write && outstanding_request.target == CHECK_TABLE_ADDR) begin
        model_addr <= outstanding_request.wdata[15:0];
      end else if (outstanding_request.target == CHECK_TABLE_DATA) begin
        model_addr <= model_addr + 1'b1;
      end
    end
  end

  // Control known out of reset
  status_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        table_ingest_set,
        table_ingest_set_valid,
        table_ctrl_response_valid,
        table_ctrl_swap_pending,
        table_ctrl_shadow_busy,
        table_ctrl_active_valid,
        table_ctrl_shadow_valid,
        table_ctrl_active_set,
        table_ctrl_empty,
        table_ctrl_event_swap
      }
  ));

  response_known :
  assert property (@(posedge clk) disable iff (checks_off)
      table_ctrl_response_valid |-> !$isunknown(
      {table_ctrl_rdata, table_ctrl_error}
  ));

  // No bank named by an item in flight is touched by the port
  port_avoids_sets_in_use :
  assert property (@(posedge clk) disable iff (checks_off) (port_touch & in_use) == '0);

  data_access_avoids_sets_in_use :
  assert property (@(posedge clk) disable iff (checks_off) data_access |-> !in_use[shadow_set]);

  port_never_meets_pileup :
  assert property (@(posedge clk) disable iff (checks_off)
      (pixel_port_access & pixel_pileup_read) == '0 && (curve_port_access & curve_pileup_read) == '0);

  // Pile-up reads are never blocked
  pixel_read_served :
  assert property (@(posedge clk) disable iff (checks_off) pileup_table_pixel_read |->
      pixel_bank_enable[pileup_table_pixel_set] && !pixel_bank_write[pileup_table_pixel_set]);

  curve_read_served :
  assert property (@(posedge clk) disable iff (checks_off) pileup_table_curve_read |->
      curve_bank_enable[pileup_table_curve_set] && !curve_bank_write[pileup_table_curve_set]);

  // A swap happens only at a header that finds it pending
  swap_only_at_header :
  assert property (@(posedge clk) disable iff (checks_off)
      swap_taken |=> table_ctrl_active_set != $past(
      table_ctrl_active_set
  ));

  no_swap_elsewhere :
  assert property (@(posedge clk) disable iff (checks_off)
      !swap_taken |=> table_ctrl_active_set == $past(
      table_ctrl_active_set
  ));

  pending_cleared_by_swap :
  assert property (@(posedge clk) disable iff (checks_off) swap_taken |=> !table_ctrl_swap_pending);

  pending_kept_until_header :
  assert property (@(posedge clk) disable iff (checks_off)
      table_ctrl_swap_pending && !ingest_table_header |=> table_ctrl_swap_pending);

  pending_set_by_request :
  assert property (@(posedge clk) disable iff (checks_off) $rose(
      table_ctrl_swap_pending
  ) |-> $past(
      port_swap_request
  ));

  // A swap request follows an accepted SWAP in the cycle after its response
  swap_request_after_response :
  assert property (@(posedge clk) disable iff (checks_off) port_swap_request |-> $past(
      table_ctrl_response_valid
  ) && !outstanding && outstanding_request.target == CHECK_SWAP && outstanding_request.write &&
      outstanding_request.wdata[0] && !outstanding_request.error);

  swap_event_per_swap :
  assert property (@(posedge clk) disable iff (checks_off) swap_taken |=> table_ctrl_event_swap);

  swap_event_only_at_swap :
  assert property (@(posedge clk) disable iff (checks_off) !swap_taken |=> !table_ctrl_event_swap);

  // The header gets the set it will use and that set's valid bit
  header_set_named :
  assert property (@(posedge clk) disable iff (checks_off)
      table_ingest_set == (table_ctrl_swap_pending ? shadow_set : active_set));

  header_set_valid :
  assert property (@(posedge clk) disable iff (checks_off)
      table_ingest_set_valid == set_valid[table_ingest_set]);

  status_valid_bits :
  assert property (@(posedge clk) disable iff (checks_off)
      table_ctrl_active_valid == set_valid[active_set]
      && table_ctrl_shadow_valid == set_valid[shadow_set]);

  // At most one set drains at a time
  pending_never_busy :
  assert property (@(posedge clk) disable iff (checks_off)
      !(table_ctrl_swap_pending && table_ctrl_shadow_busy));

  pending_shadow_valid :
  assert property (@(posedge clk) disable iff (checks_off)
      table_ctrl_swap_pending |-> table_ctrl_shadow_valid);

  // Busy covers the hold and every item in flight, and nothing more
  busy_during_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      swap_hold != '0 |-> table_ctrl_shadow_busy);

  busy_while_counted :
  assert property (@(posedge clk) disable iff (checks_off)
      count[shadow_set] != '0 |-> table_ctrl_shadow_busy);

  busy_exact :
  assert property (@(posedge clk) disable iff (checks_off)
      table_ctrl_shadow_busy |-> swap_hold != '0 || count[shadow_set] != '0);

  // Counts never underflow or overflow and match the design
  count_no_underflow :
  assert property (@(posedge clk) disable iff (checks_off)
      matrix_table_item_valid |-> count[matrix_table_item_set] != '0);

  count_no_overflow :
  assert property (@(posedge clk) disable iff (checks_off)
      ingest_table_item_valid |-> in_flight[ingest_table_item_set] != '1);

  counts_match :
  assert property (@(posedge clk) disable iff (checks_off)
      COUNT_W'(in_flight[0]) == count[0] && COUNT_W'(in_flight[1]) == count[1]);

  empty_matches :
  assert property (@(posedge clk) disable iff (checks_off) table_ctrl_empty == (count == '0));

  // The valid bit changes only by an accepted request
  valid_changed_by_request :
  assert property (@(posedge clk) disable iff (checks_off)
      port_valid_write |-> outstanding && !outstanding_request.error && outstanding_request.write
      && outstanding_request.target inside {CHECK_TABLE_ID, CHECK_TABLE_DATA, CHECK_TABLE_VALID});

  // One response per request, within the bound
  request_one_at_a_time :
  assert property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid |-> !outstanding);

  response_after_request :
  assert property (@(posedge clk) disable iff (checks_off)
      table_ctrl_response_valid |-> outstanding);

  response_in_time :
  assert property (@(posedge clk) disable iff (checks_off)
      outstanding && outstanding_age >= AGE_W'(PCD_TABLE_RESPONSE_MAX) |-> table_ctrl_response_valid);

  response_error_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      table_ctrl_response_valid |-> table_ctrl_error == outstanding_request.error);

  response_rdata_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      table_ctrl_response_valid && outstanding_request.rdata_known |->
      table_ctrl_rdata == outstanding_request.rdata);

  // Cover swaps and their meetings
  swap_requested :
  cover property (@(posedge clk) disable iff (checks_off) port_swap_request);

  swap_taken_at_header :
  cover property (@(posedge clk) disable iff (checks_off) swap_taken);

  swap_taken_with_view_in_flight :
  cover property (@(posedge clk) disable iff (checks_off) swap_taken && count[active_set] != '0);

  second_swap_while_pending :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_SWAP && request_write
      && ctrl_table_request.wdata[0] && table_ctrl_swap_pending && !expect_error);

  table_write_as_swap_taken :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_write && swap_taken
      && request_target inside {CHECK_TABLE_ID, CHECK_TABLE_DATA, CHECK_TABLE_VALID});

  table_write_after_hold :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_write && request_target == CHECK_TABLE_DATA
      && !expect_error && swap_hold == '0 && $past(
      swap_hold == HOLD_W'(1)
  ));

  busy_after_hold :
  cover property (@(posedge clk) disable iff (checks_off)
      table_ctrl_shadow_busy && swap_hold == '0);

  // Cover each refusal
  refused_swap_invalid :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_SWAP && request_write
      && ctrl_table_request.wdata[0] && !table_ctrl_shadow_valid);

  refused_swap_busy :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_SWAP && request_write
      && ctrl_table_request.wdata[0] && table_ctrl_shadow_valid && table_ctrl_shadow_busy);

  refused_data_write_busy :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_TABLE_DATA && request_write
      && table_ctrl_shadow_busy);

  refused_data_write_pending :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_TABLE_DATA && request_write
      && table_ctrl_swap_pending);

  refused_data_read_busy :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_TABLE_DATA && !request_write
      && table_ctrl_shadow_busy);

  refused_data_read_pending :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_TABLE_DATA && !request_write
      && table_ctrl_swap_pending);

  refused_table_id_write :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_TABLE_ID && request_write && blocked);

  refused_table_valid_write :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_TABLE_VALID && request_write && blocked);

  refused_pixel_address :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_TABLE_DATA && model_sel == 2'd0
      && !address_in_range);

  refused_curve_address :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_TABLE_DATA && model_sel == 2'd1
      && !address_in_range);

  refused_coef_address :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_TABLE_DATA && model_sel == 2'd2
      && !address_in_range);

  refused_table_sel :
  cover property (@(posedge clk) disable iff (checks_off)
      ctrl_table_request_valid && request_target == CHECK_TABLE_SEL && request_write
      && ctrl_table_request.wdata[1:0] == 2'd3);

endmodule
