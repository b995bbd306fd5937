// Table manager checker

module vhc_table_mgr_chk
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1,
    parameter int unsigned NUM_CONV = 512
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input tbl_rd_req_t                           correct_table_req,
    input tbl_rd_rsp_t                           table_correct_rsp,
    input logic                                  read_stage_sample,
    input logic                                  read_stage_header,
    input logic                                  read_stage_trailer,
    input logic                                  view_open,
    input tbl_vec_t                              active_bank,
    input tbl_vec_t                              pending_swap,
    input tbl_vec_t                              table_valid,
    input logic        [NUM_SETS-1:0]            slice_valid,
    input tbl_vec_t                              swap_take,
    input tbl_vec_t                              swap_accept,
    input tbl_vec_t                              owned,
    input tbl_vec_t                              locked,
    input logic        [NUM_SETS-1:0][OFS_W-1:0] dark_rdata,
    input flat_entry_t [NUM_SETS-1:0]            flat_rdata,
    input slice_word_t [NUM_SETS-1:0]            slice_rdata,
    input logic                                  prior_grant,
    input logic                                  table_capture_prior_rsp_valid,
    input logic                                  tracker_grant,
    input logic                                  table_tracker_rd_rsp_valid,
    input events_t                               table_ctrl_events,
    input logic                                  ctrl_table_swap_valid,
    input tbl_vec_t                              ctrl_table_swap_tables,
    input tbl_vec_t                              tracker_swap,
    input logic                                  capture_table_own,
    input logic                                  capture_table_own_set,
    input chan_table_e                           capture_table_own_table,
    input logic                                  track_enable,
    input tbl_vec_t                              engine_write_valid,
    input tbl_vec_t                              datapath_read,
    input tbl_vec_t                              axi_bank_valid,
    input logic                                  axi_bank_write,
    input logic                                  axi_bank_select,
    input tbl_vec_t                              bank_axi_ready
);

  localparam int unsigned NUM_CHAN = NUM_CONV * CHAN_PER_CONV;
  localparam tbl_vec_t TABLES_PRESENT = (NUM_SETS > 1) ? 5'b11111 : 5'b10011;
  localparam slice_entry_t SLICE_IDENTITY = '{offset: '0, gain: SGAIN_ONE};

  typedef struct packed {
    logic any;
    logic sample;
    logic slice;
    logic header;
    logic other;
    logic set;
  } request_note_t;

  logic                                    reset_armed;

  logic                                    reset_seen;
  logic                                    checks_off;
  request_note_t                           request_note;
  request_note_t                           request_line       [TBL_RD_LAT];
  request_note_t                           response_note;
  tbl_vec_t                                active_line        [TBL_RD_LAT];
  tbl_vec_t                                read_stage_active;
  tbl_vec_t                                header_active;
  logic          [NUM_SETS-1:0][OFS_W-1:0] dark_rdata_s4;
  flat_entry_t   [NUM_SETS-1:0]            flat_rdata_s4;
  slice_word_t   [NUM_SETS-1:0]            slice_rdata_s4;
  tbl_vec_t                                active_bank_before;
  tbl_vec_t                                swap_take_before;
  tbl_vec_t                                table_valid_before;
  logic          [NUM_SETS-1:0]            slice_valid_before;
  events_t                                 own_events;
  view_tables_t                            response_tables;
  tbl_vec_t                                expected_owned;
  logic                                    capture_set;
  logic                                    capture_flat;
  logic                                    swap_window;
  tbl_vec_t                                axi_write_grant;
  tbl_vec_t                                axi_active_read;
  logic          [TBL_BITS-1:0][      1:0] active_read_waits;
  logic          [   OFS_W-1:0]            expected_offset;
  flat_entry_t                             expected_flat;
  slice_word_t                             expected_slice;

  // Arm after the first reset
  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  // Recall the request of each response
  assign request_note.any = correct_table_req.sample || correct_table_req.header ||
      correct_table_req.trailer;
  assign request_note.sample = correct_table_req.sample;
  assign request_note.slice = correct_table_req.sample && correct_table_req.slice;
  assign request_note.header = correct_table_req.header;
  assign request_note.other = correct_table_req.sample || correct_table_req.trailer;
  assign request_note.set = (NUM_SETS > 1) ? correct_table_req.set : 1'b0;

  always_ff @(posedge clk) begin
    request_line[0] <= request_note;
    active_line[0]  <= active_bank;
    for (int stage = 1; stage < TBL_RD_LAT; stage++) begin
      request_line[stage] <= request_line[stage-1];
      active_line[stage]  <= active_line[stage-1];
    end
    dark_rdata_s4 <= dark_rdata;
    flat_rdata_s4 <= flat_rdata;
    slice_rdata_s4 <= slice_rdata;
    active_bank_before <= active_bank;
    swap_take_before <= swap_take;
    table_valid_before <= table_valid;
    slice_valid_before <= slice_valid;
  end

  assign response_note = request_line[TBL_RD_LAT-1];
  assign read_stage_active = active_line[TBL_RD_LAT-2];
  assign header_active = active_line[TBL_RD_LAT-3];
  assign response_tables = table_correct_rsp.tables;

  // Expected values of the response
  always_comb begin
    expected_offset = '0;
    expected_flat   = '{bad: 1'b0, gain: GAIN_ONE};
    expected_slice  = {SLICES{SLICE_IDENTITY}};
    for (int set = 0; set < NUM_SETS; set++) begin
      if (response_note.set == 1'(set)) begin
        if (response_tables.dark_valid) begin
          expected_offset = dark_rdata_s4[set];
        end
        if (response_tables.flat_valid) begin
          expected_flat = flat_rdata_s4[set];
        end
        if (response_tables.slice_valid) begin
          expected_slice = slice_rdata_s4[set];
        end
      end
    end
  end

  always_comb begin
    own_events = '1;
    own_events.axi_error = 1'b0;
    own_events.axi_gain_bad = 1'b0;
    own_events.cmd_refused = 1'b0;
  end

  // Owners as the ownership rules name them
  assign capture_set  = (NUM_SETS > 1) && capture_table_own_set;
  assign capture_flat = capture_table_own_table == TBL_FLAT;

  always_comb begin
    expected_owned = '0;
    expected_owned[{1'b0, capture_set, capture_flat}] = capture_table_own;
    expected_owned[TBL_BIT_SLICE] = track_enable;
    expected_owned = expected_owned & TABLES_PRESENT;
  end

  assign swap_window = !read_stage_sample && !read_stage_trailer && (read_stage_header || !view_open);

  // Count the cycles an AXI read of an active bank waits while the datapath leaves it free
  for (genvar index = 0; index < TBL_BITS; index++) begin : g_axi_table
    assign axi_write_grant[index] = axi_bank_valid[index] && axi_bank_write && bank_axi_ready[index];
    assign axi_active_read[index] = axi_bank_valid[index] && !axi_bank_write &&
        (axi_bank_select == active_bank[index]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_read_waits[index] <= '0;
      end else if (!axi_active_read[index] || bank_axi_ready[index]) begin
        active_read_waits[index] <= '0;
      end else if (!datapath_read[index] && (active_read_waits[index] != '1)) begin
        active_read_waits[index] <= active_read_waits[index] + 1'b1;
      end
    end
  end

  // Request known out of reset
  request_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        correct_table_req.sample,
        correct_table_req.slice,
        correct_table_req.header,
        correct_table_req.trailer
      }
  ));

  request_fields_known :
  assert property (@(posedge clk) disable iff (checks_off) request_note.any |-> !$isunknown(
      correct_table_req
  ));

  request_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_table_req.sample |-> 32'(correct_table_req.chan) < NUM_CHAN);

  request_slice_first_channel :
  assert property (@(posedge clk) disable iff (checks_off)
      correct_table_req.slice |-> correct_table_req.sample &&
      (correct_table_req.chan[LOCAL_W-1:0] == '0));

  // Response exactly TBL_RD_LAT cycles after its request
  response_set_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      response_note.any |-> response_tables.set == response_note.set);

  response_offset :
  assert property (@(posedge clk) disable iff (checks_off)
      response_note.sample |-> table_correct_rsp.offset == expected_offset);

  response_flat :
  assert property (@(posedge clk) disable iff (checks_off)
      response_note.sample |-> table_correct_rsp.flat == expected_flat);

  response_slice_word :
  assert property (@(posedge clk) disable iff (checks_off)
      response_note.slice |-> table_correct_rsp.slice == expected_slice);

  // Samples and trailers read the banks of the open view, a header those after its swaps
  response_banks_in_view :
  assert property (@(posedge clk) disable iff (checks_off)
      response_note.other |->
      (response_tables.dark_bank == read_stage_active[{1'b0, response_note.set, 1'b0}]) &&
      (response_tables.flat_bank == read_stage_active[{1'b0, response_note.set, 1'b1}]) &&
      (response_tables.slice_bank == read_stage_active[TBL_BIT_SLICE]));

  response_banks_at_header :
  assert property (@(posedge clk) disable iff (checks_off)
      response_note.header |->
      (response_tables.dark_bank == header_active[{1'b0, response_note.set, 1'b0}]) &&
      (response_tables.flat_bank == header_active[{1'b0, response_note.set, 1'b1}]) &&
      (response_tables.slice_bank == header_active[TBL_BIT_SLICE]));

  // Swaps only between views
  swap_between_views :
  assert property (@(posedge clk) disable iff (checks_off)
      (swap_take != '0) |->
      !read_stage_sample && !read_stage_trailer && (read_stage_header || !view_open));

  swap_only_pending :
  assert property (@(posedge clk) disable iff (checks_off) (swap_take & ~pending_swap) == '0);

  banks_change_by_swap :
  assert property (@(posedge clk) disable iff (checks_off)
      active_bank == (active_bank_before ^ swap_take_before));

  valid_changes_by_swap :
  assert property (@(posedge clk) disable iff (checks_off)
      ((table_valid ^ table_valid_before) & ~swap_take_before) == '0);

  slice_valid_changes_by_swap :
  assert property (@(posedge clk) disable iff (checks_off)
      (slice_valid != slice_valid_before) |-> swap_take_before[TBL_BIT_SLICE]);

  slice_valid_reported :
  assert property (@(posedge clk) disable iff (checks_off)
      table_valid[TBL_BIT_SLICE] == slice_valid[0]);

  pending_view_open_waits :
  assert property (@(posedge clk) disable iff (checks_off)
      view_open && read_stage_sample |-> swap_take == '0);

  // Owned and locked tables take no swap request
  swap_respects_owner :
  assert property (@(posedge clk) disable iff (checks_off) (swap_accept & (owned | locked)) == '0);

  // A pending swap is taken at the first view boundary
  pending_taken_at_boundary :
  assert property (@(posedge clk) disable iff (checks_off)
      swap_window |-> swap_take == pending_swap);

  // A refused request leaves nothing pending, an accepted one stays pending until taken
  for (genvar index = 0; index < TBL_BITS; index++) begin : g_swap_request
    swap_refused_not_pending :
    assert property (@(posedge clk) disable iff (checks_off)
        ctrl_table_swap_valid && ctrl_table_swap_tables[index] && TABLES_PRESENT[index] &&
        (owned[index] || locked[index]) && !pending_swap[index] && !tracker_swap[index] |=>
        !pending_swap[index]);

    swap_accepted_pending :
    assert property (@(posedge clk) disable iff (checks_off)
        ctrl_table_swap_valid && ctrl_table_swap_tables[index] && TABLES_PRESENT[index] &&
        !owned[index] && !locked[index] |=> pending_swap[index]);
  end

  // Each shadow has the owner that the ownership rules name, and only its owner writes it
  owners_as_specified :
  assert property (@(posedge clk) disable iff (checks_off) owned == expected_owned);

  engine_writes_owned :
  assert property (@(posedge clk) disable iff (checks_off) (engine_write_valid & ~owned) == '0);

  for (genvar index = 0; index < TBL_BITS; index++) begin : g_axi_write
    axi_writes_free_shadow :
    assert property (@(posedge clk) disable iff (checks_off)
        axi_write_grant[index] |->
        !owned[index] && !pending_swap[index] && (axi_bank_select != active_bank[index]) &&
        !engine_write_valid[index]);

    // An AXI read of an active bank takes at most the second cycle the datapath leaves free
    axi_active_read_bound :
    assert property (@(posedge clk) disable iff (checks_off) active_read_waits[index] <= 2'd1);
  end

  absent_tables_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      ((active_bank | pending_swap | table_valid) & ~TABLES_PRESENT) == '0);

  // Engine reads answered TBL_RD_LAT cycles after their grant
  prior_latency :
  assert property (@(posedge clk) disable iff (checks_off) table_capture_prior_rsp_valid == $past(
      prior_grant, TBL_RD_LAT
  ));

  tracker_latency :
  assert property (@(posedge clk) disable iff (checks_off) table_tracker_rd_rsp_valid == $past(
      tracker_grant, TBL_RD_LAT
  ));

  // Only the events of this unit
  events_owned :
  assert property (@(posedge clk) disable iff (checks_off) (table_ctrl_events & own_events) == '0);

endmodule
