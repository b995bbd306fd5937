// Table manager

module vhc_table_mgr
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1,
    parameter int unsigned NUM_CONV = 512
) (
    input logic clk,
    input logic rst_n,

    // Each unit reads only its own fields of the configuration
    // verilator lint_off UNUSEDSIGNAL
    input cfg_t ctrl_table_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Datapath read port
    input  tbl_rd_req_t correct_table_req,
    output tbl_rd_rsp_t table_correct_rsp,

    // AXI4 table port
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [           7:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // Commands and status
    input  logic                    ctrl_table_swap_valid,
    input  tbl_vec_t                ctrl_table_swap_tables,
    input  logic                    ctrl_table_complete_valid,
    input  tbl_vec_t                ctrl_table_complete_tables,
    output tbl_vec_t                table_ctrl_active,
    output tbl_vec_t                table_ctrl_valid,
    output logic     [MAX_SETS-1:0] table_ctrl_slice_valid,
    output tbl_vec_t                table_ctrl_complete,
    output tbl_vec_t                table_ctrl_pending,
    output tbl_vec_t                table_ctrl_owned,
    output tbl_vec_t                table_ctrl_locked,
    output events_t                 table_ctrl_events,

    // Capture engines, index bits above the table size are unused in reduced builds
    // verilator lint_off UNUSEDSIGNAL
    input  logic                     capture_table_own,
    input  logic                     capture_table_own_set,
    input  chan_table_e              capture_table_own_table,
    input  logic                     capture_table_wr_valid,
    input  logic        [CHAN_W-1:0] capture_table_wr_chan,
    input  logic        [  GAIN_W:0] capture_table_wr_data,
    input  logic                     capture_table_done,
    input  logic                     capture_table_prior_valid,
    input  logic        [CHAN_W-1:0] capture_table_prior_chan,
    output logic                     table_capture_prior_ready,
    output logic                     table_capture_prior_rsp_valid,
    output logic        [ OFS_W-1:0] table_capture_prior_rsp_offset,

    // Tracker
    input  logic                       tracker_table_rd_valid,
    input  logic        [  CONV_W-1:0] tracker_table_rd_conv,
    output logic                       table_tracker_rd_ready,
    output logic                       table_tracker_rd_rsp_valid,
    output slice_word_t [NUM_SETS-1:0] table_tracker_rd_rsp_word,
    input  logic                       tracker_table_wr_valid,
    input  logic        [  CONV_W-1:0] tracker_table_wr_conv,
    input  slice_word_t [NUM_SETS-1:0] tracker_table_wr_word,
    input  logic                       tracker_table_done,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [NUM_CONV-1:0] table_tracker_mask
);

  localparam int unsigned NUM_CHAN = NUM_CONV * CHAN_PER_CONV;
  localparam int unsigned CHAN_ADDR_W = $clog2(NUM_CHAN);
  localparam int unsigned CONV_ADDR_W = $clog2(NUM_CONV);
  localparam int unsigned CHAN_TABLES = 2 * NUM_SETS;
  localparam int unsigned SLICE_RAM_W = NUM_SETS * SLICE_WORD_W;
  localparam tbl_vec_t TABLES_PRESENT = (NUM_SETS > 1) ? 5'b11111 : 5'b10011;

  localparam slice_entry_t SLICE_IDENTITY = '{offset: '0, gain: SGAIN_ONE};
  localparam flat_entry_t FLAT_IDENTITY = '{bad: 1'b0, gain: GAIN_ONE};

  // Table state
  tbl_vec_t                                            active_bank;
  tbl_vec_t                                            pending_swap;
  logic         [              1:0][TBL_BIT_SLICE-1:0] bank_complete;
  logic         [     NUM_SETS-1:0][              1:0] slice_complete;
  logic         [     NUM_SETS-1:0][              1:0] slice_written;
  logic         [     NUM_SETS-1:0]                    slice_valid;
  logic         [     NUM_SETS-1:0]                    slice_shadow_complete;
  logic                                                slice_shadow;
  logic                                                slice_mark;
  logic                                                tracker_write;
  tbl_vec_t                                            table_valid;
  tbl_vec_t                                            shadow_complete;
  tbl_vec_t                                            swap_take;
  tbl_vec_t                                            swap_accept;
  tbl_vec_t                                            swap_refuse;
  tbl_vec_t                                            complete_accept;
  tbl_vec_t                                            complete_refuse;
  logic         [TBL_BIT_SLICE-1:0]                    complete_mark;
  tbl_vec_t                                            tracker_swap;
  tbl_vec_t                                            owned;
  tbl_vec_t                                            locked;
  tbl_vec_t                                            capture_select;
  logic                                                capture_set;
  logic                                                capture_done;
  logic                                                tracker_owns;
  logic                                                tracker_done;
  logic                                                command_refused;

  // Datapath read pipeline
  tbl_rd_req_t                                         request_s1;
  logic                                                view_open;
  logic                                                swap_window_s1;
  tbl_vec_t                                            datapath_read_s1;
  logic         [  CHAN_ADDR_W-1:0]                    chan_addr_s1;
  logic         [  CONV_ADDR_W-1:0]                    conv_addr_s1;
  logic                                                set_s2;
  logic                                                set_s3;
  view_tables_t                                        tables_s2;
  view_tables_t                                        tables_s3;

  // Memory ports
  logic         [     NUM_SETS-1:0][        OFS_W-1:0] dark_rdata;
  flat_entry_t  [     NUM_SETS-1:0]                    flat_rdata;
  slice_word_t  [     NUM_SETS-1:0]                    slice_rdata;
  logic         [  CHAN_TABLES-1:0][         GAIN_W:0] chan_axi_rdata;
  slice_word_t  [     NUM_SETS-1:0]                    slice_axi_rdata;
  tbl_vec_t                                            engine_read_valid;
  tbl_vec_t                                            engine_read_go;
  tbl_vec_t                                            engine_read_ready;
  tbl_vec_t                                            engine_write_valid;
  tbl_vec_t                                            axi_bank_valid;
  logic                                                axi_bank_write;
  logic                                                axi_bank_select;
  // verilator lint_off UNUSEDSIGNAL
  logic         [       CHAN_W-1:0]                    axi_bank_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic         [         GAIN_W:0]                    axi_bank_chan_wdata;
  slice_word_t  [     NUM_SETS-1:0]                    axi_bank_slice_wdata;
  tbl_vec_t                                            bank_axi_ready;
  logic         [              1:0][     TBL_BITS-1:0] axi_table_clear;
  logic                                                axi_table_clear_set;
  logic                                                axi_table_error;
  logic                                                axi_table_gain_bad;

  // Turns of AXI and engine reads of an active bank
  tbl_vec_t                                            axi_active_read;
  tbl_vec_t                                            axi_turn;
  tbl_vec_t                                            axi_first;

  // Engine read pipelines
  logic                                                prior_grant;
  logic                                                prior_valid_s1;
  logic                                                prior_valid_s2;
  logic                                                prior_valid_s3;
  logic                                                prior_identity_s1;
  logic                                                prior_identity_s2;
  logic                                                prior_set_s1;
  logic                                                prior_set_s2;
  logic         [        OFS_W-1:0]                    prior_offset_s3;
  logic                                                tracker_grant;
  logic                                                tracker_valid_s1;
  logic                                                tracker_valid_s2;
  logic                                                tracker_valid_s3;
  logic         [     NUM_SETS-1:0]                    tracker_identity_s1;
  logic         [     NUM_SETS-1:0]                    tracker_identity_s2;
  slice_word_t  [     NUM_SETS-1:0]                    tracker_word_s3;

  // Resolve owners and locks
  assign capture_set  = (NUM_SETS > 1) ? capture_table_own_set : 1'b0;
  assign tracker_owns = ctrl_table_cfg.track_enable;

  always_comb begin
    capture_select = '0;
    locked = '0;
    if (capture_table_own) begin
      capture_select[{1'b0, capture_set, capture_table_own_table==TBL_FLAT}] = 1'b1;
      locked[{1'b0, capture_set, 1'b0}] = 1'b1;
    end
    capture_select = capture_select & TABLES_PRESENT;
    locked = locked & TABLES_PRESENT;
  end

  always_comb begin
    owned = capture_select;
    owned[TBL_BIT_SLICE] = tracker_owns;
  end

  assign capture_done = capture_table_done && capture_table_own;
  assign tracker_done = tracker_table_done && tracker_owns;

  // Register the datapath request as the table-read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_s1 <= '0;
    end else begin
      request_s1 <= correct_table_req;
      if (NUM_SETS < 2) begin
        request_s1.set <= 1'b0;
      end
    end
  end

  // Track the view at the table-read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_open <= 1'b0;
    end else if (request_s1.header) begin
      view_open <= 1'b1;
    end else if (request_s1.trailer) begin
      view_open <= 1'b0;
    end
  end

  // Take pending swaps between views, the header's own swaps included
  assign swap_window_s1 = !request_s1.sample && !request_s1.trailer &&
      (request_s1.header || !view_open);
  assign swap_take = pending_swap & {TBL_BITS{swap_window_s1}};

  // Accept or refuse commands
  assign swap_refuse = ctrl_table_swap_valid ?
      (ctrl_table_swap_tables & TABLES_PRESENT & (owned | locked)) : '0;
  assign swap_accept = ctrl_table_swap_valid ?
      (ctrl_table_swap_tables & TABLES_PRESENT & ~(owned | locked)) : '0;
  assign complete_refuse = ctrl_table_complete_valid ?
      (ctrl_table_complete_tables & TABLES_PRESENT & owned) : '0;
  assign complete_accept = ctrl_table_complete_valid ?
      (ctrl_table_complete_tables & TABLES_PRESENT & ~owned) : '0;
  assign command_refused = (|swap_refuse) || (|complete_refuse);

  assign tracker_swap = tracker_done ? tbl_vec_t'(1 << TBL_BIT_SLICE) : '0;
  assign complete_mark = complete_accept[TBL_BIT_SLICE-1:0] |
      (capture_done ? capture_select[TBL_BIT_SLICE-1:0] : '0);

  // Update banks, pending swaps and complete bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank  <= '0;
      pending_swap <= '0;
    end else begin
      active_bank  <= active_bank ^ swap_take;
      pending_swap <= (pending_swap & ~swap_take) | swap_accept | tracker_swap;
    end
  end

  // A write that clears a complete bit wins over a mark in the same cycle
  for (genvar bank = 0; bank < 2; bank++) begin : g_complete
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_complete[bank] <= '0;
      end else begin
        bank_complete[bank] <= (bank_complete[bank] | (complete_mark &
            (bank[0] ? ~active_bank[TBL_BIT_SLICE-1:0] : active_bank[TBL_BIT_SLICE-1:0]))) &
            ~axi_table_clear[bank][TBL_BIT_SLICE-1:0];
      end
    end
  end

  // Keep slice complete and written bits per set, so a half never written reads as identity
  // A walk's writes clear the shadow's complete bits, so a walk cut short leaves it incomplete.
  assign slice_shadow = !active_bank[TBL_BIT_SLICE];
  assign slice_mark = complete_accept[TBL_BIT_SLICE];
  assign tracker_write = engine_write_valid[TBL_BIT_SLICE] && !swap_take[TBL_BIT_SLICE];

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_slice_set
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic shadow;
      logic axi_written;
      logic written_now;

      assign shadow = slice_shadow == bank[0];
      assign axi_written = axi_table_clear[bank][TBL_BIT_SLICE] && (axi_table_clear_set == set[0]);
      assign written_now = axi_written || (shadow && (tracker_write || tracker_done));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slice_written[set][bank] <= 1'b0;
        end else if (written_now) begin
          slice_written[set][bank] <= 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slice_complete[set][bank] <= 1'b0;
        end else if (axi_written || (shadow && tracker_write)) begin
          slice_complete[set][bank] <= 1'b0;
        end else if (shadow && ((slice_mark && slice_written[set][bank]) || tracker_done)) begin
          slice_complete[set][bank] <= 1'b1;
        end
      end
    end

    assign slice_valid[set] = slice_complete[set][active_bank[TBL_BIT_SLICE]];
    assign slice_shadow_complete[set] = slice_complete[set][slice_shadow];
  end

  // Report the slice valid bit of set 0, and the slice shadow as complete only for every set
  for (genvar index = 0; index < TBL_BIT_SLICE; index++) begin : g_status
    assign table_valid[index] = bank_complete[active_bank[index]][index];
    assign shadow_complete[index] = bank_complete[!active_bank[index]][index];
  end

  assign table_valid[TBL_BIT_SLICE] = slice_valid[0];
  assign shadow_complete[TBL_BIT_SLICE] = &slice_shadow_complete;

  assign table_ctrl_active = active_bank;
  assign table_ctrl_valid = table_valid;

  // Report the slice valid bit of every set
  for (genvar set = 0; set < MAX_SETS; set++) begin : g_slice_valid_out
    if (set < NUM_SETS) begin : g_set_present
      assign table_ctrl_slice_valid[set] = slice_valid[set];
    end else begin : g_set_absent
      assign table_ctrl_slice_valid[set] = 1'b0;
    end
  end
  assign table_ctrl_complete = shadow_complete;
  assign table_ctrl_pending = pending_swap;
  assign table_ctrl_owned = owned;
  assign table_ctrl_locked = locked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_ctrl_events <= '0;
    end else begin
      table_ctrl_events <= '0;
      table_ctrl_events.axi_error <= axi_table_error;
      table_ctrl_events.axi_gain_bad <= axi_table_gain_bad;
      table_ctrl_events.cmd_refused <= command_refused;
    end
  end

  // Decode the datapath reads of each memory
  assign chan_addr_s1 = request_s1.chan[CHAN_ADDR_W-1:0];
  assign conv_addr_s1 = CONV_ADDR_W'(request_s1.chan >> LOCAL_W);

  always_comb begin
    datapath_read_s1 = '0;
    for (int set = 0; set < NUM_SETS; set++) begin
      datapath_read_s1[2*set]   = request_s1.sample && (request_s1.set == 1'(set));
      datapath_read_s1[2*set+1] = request_s1.sample && (request_s1.set == 1'(set));
    end
    datapath_read_s1[TBL_BIT_SLICE] = request_s1.sample && request_s1.slice;
  end

  // Capture the view tables after any swap of the read stage
  always_comb begin
    tables_s2.set = set_s2;
    tables_s2.dark_bank = active_bank[{1'b0, set_s2, 1'b0}];
    tables_s2.flat_bank = active_bank[{1'b0, set_s2, 1'b1}];
    tables_s2.slice_bank = active_bank[TBL_BIT_SLICE];
    tables_s2.dark_valid = table_valid[{1'b0, set_s2, 1'b0}];
    tables_s2.flat_valid = table_valid[{1'b0, set_s2, 1'b1}];
    tables_s2.slice_valid = 1'b0;
    for (int set = 0; set < NUM_SETS; set++) begin
      if (set_s2 == 1'(set)) begin
        tables_s2.slice_valid = slice_valid[set];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_s2 <= 1'b0;
      set_s3 <= 1'b0;
      tables_s3 <= '0;
    end else begin
      set_s2 <= request_s1.set;
      set_s3 <= set_s2;
      tables_s3 <= tables_s2;
    end
  end

  // Select the set and substitute identity for tables that are not valid
  always_ff @(posedge clk) begin
    table_correct_rsp.offset <= '0;
    table_correct_rsp.flat   <= FLAT_IDENTITY;
    table_correct_rsp.slice  <= {SLICES{SLICE_IDENTITY}};
    for (int set = 0; set < NUM_SETS; set++) begin
      if (set_s3 == 1'(set)) begin
        if (tables_s3.dark_valid) begin
          table_correct_rsp.offset <= dark_rdata[set];
        end
        if (tables_s3.flat_valid) begin
          table_correct_rsp.flat <= flat_rdata[set];
        end
        if (tables_s3.slice_valid) begin
          table_correct_rsp.slice <= slice_rdata[set];
        end
      end
    end
    table_correct_rsp.tables <= tables_s3;
  end

  // Route engine ports to their memories
  assign prior_grant   = capture_table_prior_valid && table_capture_prior_ready;
  assign tracker_grant = tracker_table_rd_valid && table_tracker_rd_ready;

  always_comb begin
    engine_read_valid = '0;
    engine_write_valid = '0;
    engine_read_valid[{1'b0, capture_set, 1'b0}] = capture_table_prior_valid;
    engine_read_valid[TBL_BIT_SLICE] = tracker_table_rd_valid;
    engine_write_valid = capture_table_wr_valid ? capture_select : '0;
    engine_write_valid[TBL_BIT_SLICE] = tracker_table_wr_valid && tracker_owns;
    engine_read_valid = engine_read_valid & TABLES_PRESENT;
    engine_write_valid = engine_write_valid & TABLES_PRESENT;
  end

  // Alternate the free cycles of an active bank between an engine read and an AXI read
  // An engine reads in every free cycle while it walks or passes, so without turns an AXI read
  // of that bank would wait for the whole walk or pass.
  always_comb begin
    for (int index = 0; index < TBL_BITS; index++) begin
      axi_active_read[index] = axi_bank_valid[index] && !axi_bank_write &&
          (axi_bank_select == active_bank[index]);
    end
  end

  assign axi_first = axi_turn & axi_active_read;
  assign engine_read_go = engine_read_valid & ~axi_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_turn <= '0;
    end else begin
      axi_turn <= axi_turn ^ (engine_read_valid & axi_active_read & ~datapath_read_s1);
    end
  end

  assign table_capture_prior_ready = engine_read_ready[{1'b0, capture_set, 1'b0}] &&
      !axi_first[{1'b0, capture_set, 1'b0}];
  assign table_tracker_rd_ready = engine_read_ready[TBL_BIT_SLICE] && !axi_first[TBL_BIT_SLICE];

  // Channel tables of each set
  for (genvar set = 0; set < NUM_SETS; set++) begin : g_set
    vhc_table_bank #(
        .DEPTH(NUM_CHAN),
        .WIDTH(OFS_W)
    ) u_dark (
        .clk               (clk),
        .rst_n             (rst_n),
        .active_bank       (active_bank[2*set]),
        .swap_take         (swap_take[2*set]),
        .datapath_read     (datapath_read_s1[2*set]),
        .datapath_addr     (chan_addr_s1),
        .engine_read_valid (engine_read_go[2*set]),
        .engine_read_addr  (capture_table_prior_chan[CHAN_ADDR_W-1:0]),
        .engine_read_ready (engine_read_ready[2*set]),
        .active_rdata      (dark_rdata[set]),
        .engine_write_valid(engine_write_valid[2*set]),
        .engine_write_addr (capture_table_wr_chan[CHAN_ADDR_W-1:0]),
        .engine_write_data (capture_table_wr_data[OFS_W-1:0]),
        .axi_valid         (axi_bank_valid[2*set]),
        .axi_write         (axi_bank_write),
        .axi_bank          (axi_bank_select),
        .axi_addr          (axi_bank_addr[CHAN_ADDR_W-1:0]),
        .axi_wdata         (axi_bank_chan_wdata[OFS_W-1:0]),
        .axi_ready         (bank_axi_ready[2*set]),
        .axi_rdata         (chan_axi_rdata[2*set][OFS_W-1:0])
    );

    // The flat table has no engine read
    vhc_table_bank #(
        .DEPTH(NUM_CHAN),
        .WIDTH(GAIN_W + 1)
    ) u_flat (
        .clk               (clk),
        .rst_n             (rst_n),
        .active_bank       (active_bank[2*set+1]),
        .swap_take         (swap_take[2*set+1]),
        .datapath_read     (datapath_read_s1[2*set+1]),
        .datapath_addr     (chan_addr_s1),
        .engine_read_valid (1'b0),
        .engine_read_addr  ('0),
        .engine_read_ready (engine_read_ready[2*set+1]),
        .active_rdata      (flat_rdata[set]),
        .engine_write_valid(engine_write_valid[2*set+1]),
        .engine_write_addr (capture_table_wr_chan[CHAN_ADDR_W-1:0]),
        .engine_write_data (capture_table_wr_data),
        .axi_valid         (axi_bank_valid[2*set+1]),
        .axi_write         (axi_bank_write),
        .axi_bank          (axi_bank_select),
        .axi_addr          (axi_bank_addr[CHAN_ADDR_W-1:0]),
        .axi_wdata         (axi_bank_chan_wdata),
        .axi_ready         (bank_axi_ready[2*set+1]),
        .axi_rdata         (chan_axi_rdata[2*set+1])
    );

    assign chan_axi_rdata[2*set][GAIN_W] = 1'b0;
  end

  // Missing sets of the SE build
  for (genvar index = CHAN_TABLES; index < TBL_BITS - 1; index++) begin : g_absent
    assign engine_read_ready[index] = 1'b0;
    assign bank_axi_ready[index] = 1'b0;
  end

  // Slice table of all sets
  vhc_table_bank #(
      .DEPTH(NUM_CONV),
      .WIDTH(SLICE_RAM_W)
  ) u_slice (
      .clk               (clk),
      .rst_n             (rst_n),
      .active_bank       (active_bank[TBL_BIT_SLICE]),
      .swap_take         (swap_take[TBL_BIT_SLICE]),
      .datapath_read     (datapath_read_s1[TBL_BIT_SLICE]),
      .datapath_addr     (conv_addr_s1),
      .engine_read_valid (engine_read_go[TBL_BIT_SLICE]),
      .engine_read_addr  (tracker_table_rd_conv[CONV_ADDR_W-1:0]),
      .engine_read_ready (engine_read_ready[TBL_BIT_SLICE]),
      .active_rdata      (slice_rdata),
      .engine_write_valid(engine_write_valid[TBL_BIT_SLICE]),
      .engine_write_addr (tracker_table_wr_conv[CONV_ADDR_W-1:0]),
      .engine_write_data (tracker_table_wr_word),
      .axi_valid         (axi_bank_valid[TBL_BIT_SLICE]),
      .axi_write         (axi_bank_write),
      .axi_bank          (axi_bank_select),
      .axi_addr          (axi_bank_addr[CONV_ADDR_W-1:0]),
      .axi_wdata         (axi_bank_slice_wdata),
      .axi_ready         (bank_axi_ready[TBL_BIT_SLICE]),
      .axi_rdata         (slice_axi_rdata)
  );

  // AXI4 slave
  vhc_table_axi #(
      .NUM_SETS(NUM_SETS),
      .NUM_CONV(NUM_CONV)
  ) u_axi (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_axi_gain_min   (ctrl_table_cfg.gain_min),
      .ctrl_axi_gain_max   (ctrl_table_cfg.gain_max),
      .s_axi_awid          (s_axi_awid),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awlen         (s_axi_awlen),
      .s_axi_awsize        (s_axi_awsize),
      .s_axi_awburst       (s_axi_awburst),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_wlast         (s_axi_wlast),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_bid           (s_axi_bid),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .s_axi_arid          (s_axi_arid),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arlen         (s_axi_arlen),
      .s_axi_arsize        (s_axi_arsize),
      .s_axi_arburst       (s_axi_arburst),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .table_axi_active    (active_bank),
      .table_axi_pending   (pending_swap),
      .table_axi_owned     (owned),
      .axi_bank_valid      (axi_bank_valid),
      .axi_bank_write      (axi_bank_write),
      .axi_bank_select     (axi_bank_select),
      .axi_bank_addr       (axi_bank_addr),
      .axi_bank_chan_wdata (axi_bank_chan_wdata),
      .axi_bank_slice_wdata(axi_bank_slice_wdata),
      .bank_axi_ready      (bank_axi_ready),
      .bank_axi_chan_rdata (chan_axi_rdata),
      .bank_axi_slice_rdata(slice_axi_rdata),
      .axi_table_clear     (axi_table_clear),
      .axi_table_clear_set (axi_table_clear_set),
      .axi_table_error     (axi_table_error),
      .axi_table_gain_bad  (axi_table_gain_bad),
      .axi_table_mask      (table_tracker_mask)
  );

  // Answer capture prior reads with the active dark offset of the owned set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prior_valid_s1 <= 1'b0;
      prior_valid_s2 <= 1'b0;
      prior_valid_s3 <= 1'b0;
      table_capture_prior_rsp_valid <= 1'b0;
    end else begin
      prior_valid_s1 <= prior_grant;
      prior_valid_s2 <= prior_valid_s1;
      prior_valid_s3 <= prior_valid_s2;
      table_capture_prior_rsp_valid <= prior_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    prior_set_s1 <= capture_set;
    prior_identity_s1 <= !table_valid[{1'b0, capture_set, 1'b0}];
    prior_set_s2 <= prior_set_s1;
    prior_identity_s2 <= prior_identity_s1;
  end

  always_ff @(posedge clk) begin
    if (prior_valid_s2) begin
      prior_offset_s3 <= '0;
      for (int set = 0; set < NUM_SETS; set++) begin
        if ((prior_set_s2 == 1'(set)) && !prior_identity_s2) begin
          prior_offset_s3 <= dark_rdata[set];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prior_valid_s3) begin
      table_capture_prior_rsp_offset <= prior_offset_s3;
    end
  end

  // Answer tracker reads with the active slice word of every set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_valid_s1 <= 1'b0;
      tracker_valid_s2 <= 1'b0;
      tracker_valid_s3 <= 1'b0;
      table_tracker_rd_rsp_valid <= 1'b0;
    end else begin
      tracker_valid_s1 <= tracker_grant;
      tracker_valid_s2 <= tracker_valid_s1;
      tracker_valid_s3 <= tracker_valid_s2;
      table_tracker_rd_rsp_valid <= tracker_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    tracker_identity_s1 <= ~slice_valid;
    tracker_identity_s2 <= tracker_identity_s1;
  end

  always_ff @(posedge clk) begin
    if (tracker_valid_s2) begin
      for (int set = 0; set < NUM_SETS; set++) begin
        tracker_word_s3[set] <= tracker_identity_s2[set] ? {SLICES{SLICE_IDENTITY}} : slice_rdata[set];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tracker_valid_s3) begin
      table_tracker_rd_rsp_word <= tracker_word_s3;
    end
  end

endmodule
