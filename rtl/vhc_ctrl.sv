// Register block

module vhc_ctrl
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1,
    parameter int unsigned NUM_CONV = 512
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Configuration
    output cfg_t ctrl_cfg,

    // Events and datapath status
    input events_t              unit_ctrl_events,
    input logic    [VIEW_W-1:0] ingest_ctrl_missing,
    input logic                 ingest_ctrl_view_open,
    input logic                 ingest_ctrl_empty,
    input logic                 egress_ctrl_empty,

    // Table commands and status
    output logic                    ctrl_table_swap_valid,
    output tbl_vec_t                ctrl_table_swap_tables,
    output logic                    ctrl_table_complete_valid,
    output tbl_vec_t                ctrl_table_complete_tables,
    input  tbl_vec_t                table_ctrl_active,
    input  tbl_vec_t                table_ctrl_valid,
    input  logic     [MAX_SETS-1:0] table_ctrl_slice_valid,
    input  tbl_vec_t                table_ctrl_complete,
    input  tbl_vec_t                table_ctrl_pending,
    input  tbl_vec_t                table_ctrl_owned,
    input  tbl_vec_t                table_ctrl_locked,

    // Capture commands and status
    output logic                       ctrl_capture_arm,
    output logic                       ctrl_capture_abort,
    input  cap_state_e                 capture_ctrl_state,
    input  cap_result_e                capture_ctrl_result,
    input  logic        [FRAMES_W-1:0] capture_ctrl_accepted,
    input  logic        [FRAMES_W-1:0] capture_ctrl_discarded,

    // Tracker status
    input logic tracker_ctrl_walking,
    input logic tracker_ctrl_swap_pending,

    output logic irq
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned COUNT_INDEX_W = $clog2(EVENTS);
  localparam events_t AMOUNT_MASK = '{missing: 1'b1, default: 1'b0};

  // Register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SWAP = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMPLETE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_TABLE_ACTIVE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_TABLE_VALID = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TABLE_OWNER = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SAT_LEVEL = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_STUCK_VIEWS = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_GAIN_MIN = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_GAIN_MAX = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAP_CFG = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAP_FRAMES = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAP_CMD = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAP_STATUS = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAP_DISCARDED = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAP_DISCARD_LIMIT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_DARK_DISTANCE = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEAK_THRESHOLD = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEAK_COUNT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_REJECT_LIMIT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLAT_TARGET = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLAT_MIN = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_CFG = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_OFS_LIMIT = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_INJ_LIMIT = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_OFS_STEP = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_GAIN_STEP = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_GAIN_MIN = 12'h094;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_GAIN_MAX = 12'h098;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_INJ_TARGET = 12'h09C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_INJ_RECIP = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_STATUS = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h104;

  // COUNT_0 to COUNT_31 fill 0x200 to 0x27C
  localparam int unsigned COUNT_BLOCK_LSB = COUNT_INDEX_W + 2;
  localparam int unsigned COUNT_BLOCK_W = APB_ADDR_W - COUNT_BLOCK_LSB;
  localparam logic [COUNT_BLOCK_W-1:0] COUNT_BLOCK = COUNT_BLOCK_W'(12'h200 >> COUNT_BLOCK_LSB);

  // Constant registers
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5648_4301;
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {6'd0, 10'(NUM_CONV), 14'd0, 2'(NUM_SETS)};

  // Tables present in this build
  localparam tbl_vec_t TABLE_EXISTS = (NUM_SETS > 1) ? 5'b11111 : 5'b10011;

  // Configuration reset values
  localparam cfg_t CFG_RESET = '{
      enable: 1'b0,
      track_enable: 1'b0,
      interp_enable: 1'b1,
      sat_level: 20'hF_FFFF,
      stuck_views: 5'd16,
      gain_min: 24'h10_0000,
      gain_max: 24'hFF_FFFF,
      cap_mode: CAP_DARK_MEAN,
      cap_set: 1'b0,
      cap_frames: 11'd256,
      cap_discard_limit: 11'd64,
      dark_distance: 17'h1000,
      leak_threshold: 17'h400,
      leak_count: 11'd0,
      reject_limit: 6'd32,
      flat_target: 20'h8_0000,
      flat_min: 20'h100,
      trk_shift: 4'd2,
      trk_interval: 8'd1,
      trk_ofs_limit: 20'h1000,
      trk_inj_limit: 20'h1000,
      trk_ofs_step: 16'h10,
      trk_gain_step: 24'h4000,
      trk_gain_min: 24'h78_0000,
      trk_gain_max: 24'h88_0000,
      trk_inj_target: 20'h4_0000,
      trk_inj_recip: 32'h2000_0000
  };

  if (NUM_SETS < 1 || NUM_SETS > MAX_SETS) begin : g_sets_check
    $error("vhc_ctrl: NUM_SETS must be 1 or 2");
  end

  if (NUM_CONV < 2 || NUM_CONV > MAX_CONV || NUM_CONV % 2 != 0) begin : g_conv_check
    $error("vhc_ctrl: NUM_CONV must be even, 2 to 512");
  end

  logic     [   APB_ADDR_W-1:0]              apb_addr;
  logic                                      apb_write_ok;
  logic                                      apb_addr_hit;
  logic     [   APB_DATA_W-1:0]              apb_read_data;

  logic                                      write_valid_s1;
  logic     [   APB_ADDR_W-1:0]              write_addr_s1;
  logic     [   APB_DATA_W-1:0]              write_data_s1;

  logic                                      swap_valid_s1;
  tbl_vec_t                                  swap_tables_s1;
  logic                                      complete_valid_s1;
  tbl_vec_t                                  complete_tables_s1;
  logic                                      capture_arm_s1;
  logic                                      capture_abort_s1;
  tbl_vec_t                                  write_tables;

  cfg_t                                      cfg_q;
  logic     [   APB_DATA_W-1:0]              irq_status_q;
  logic     [   APB_DATA_W-1:0]              irq_enable_q;
  logic     [   APB_DATA_W-1:0]              irq_clear;
  logic                                      irq_q;

  logic                                      capture_active;
  logic                                      swap_pending;
  logic     [   APB_DATA_W-1:0]              status_word;

  logic                                      counter_clear_valid;
  logic     [COUNT_INDEX_W-1:0]              counter_clear_index;
  logic     [       EVENTS-1:0][ VIEW_W-1:0] counter_amounts;
  logic     [       EVENTS-1:0][COUNT_W-1:0] counter_counts;

  // Serve the APB4 access
  // Every access completes in its second cycle, so no read waits for a response.
  vhc_apb_port #(
      .ADDR_W(APB_ADDR_W),
      .DATA_W(APB_DATA_W)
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
      // verilator lint_on PINCONNECTEMPTY
      .request_addr        (apb_addr),
      .request_write_accept(apb_write_ok),
      .request_read_data   (apb_read_data),
      .request_error       (!apb_addr_hit),
      .request_wait        (1'b0),
      .response_valid      (1'b0),
      .response_read_data  ('0),
      .response_error      (1'b0),
      .write_valid         (write_valid_s1),
      .write_addr          (write_addr_s1),
      .write_data          (write_data_s1)
  );

  assign write_tables = pwdata[TBL_BITS-1:0] & TABLE_EXISTS;

  // Status sources
  assign capture_active = !(capture_ctrl_state inside {CAP_IDLE, CAP_DONE, CAP_FAILED});
  assign swap_pending = (|(table_ctrl_pending & TABLE_EXISTS)) || tracker_ctrl_swap_pending;

  assign status_word = APB_DATA_W'({
    swap_pending,
    egress_ctrl_empty,
    ingest_ctrl_empty,
    tracker_ctrl_walking,
    capture_active,
    ingest_ctrl_view_open
  });

  // Read multiplexer and address check
  always_comb begin
    apb_addr_hit  = 1'b1;
    apb_read_data = '0;
    if (apb_addr[APB_ADDR_W-1:COUNT_BLOCK_LSB] == COUNT_BLOCK) begin
      apb_read_data = counter_counts[apb_addr[COUNT_BLOCK_LSB-1:2]];
    end else begin
      case (apb_addr)
        ADDR_ID: apb_read_data = ID_VALUE;
        ADDR_BUILD: apb_read_data = BUILD_VALUE;
        ADDR_CTRL:
        apb_read_data = APB_DATA_W'({cfg_q.interp_enable, cfg_q.track_enable, cfg_q.enable});
        ADDR_STATUS: apb_read_data = status_word;
        ADDR_SWAP: apb_read_data = APB_DATA_W'(table_ctrl_pending & TABLE_EXISTS);
        ADDR_COMPLETE: apb_read_data = APB_DATA_W'(table_ctrl_complete & TABLE_EXISTS);
        ADDR_TABLE_ACTIVE: apb_read_data = APB_DATA_W'(table_ctrl_active & TABLE_EXISTS);
        ADDR_TABLE_VALID:
        apb_read_data = APB_DATA_W'({
          table_ctrl_slice_valid[MAX_SETS-1] && (NUM_SETS > 1), table_ctrl_valid & TABLE_EXISTS
        });
        ADDR_TABLE_OWNER:
        apb_read_data = APB_DATA_W'({
          table_ctrl_locked & TABLE_EXISTS, 3'b000, table_ctrl_owned & TABLE_EXISTS
        });
        ADDR_SAT_LEVEL: apb_read_data = APB_DATA_W'(cfg_q.sat_level);
        ADDR_STUCK_VIEWS: apb_read_data = APB_DATA_W'(cfg_q.stuck_views);
        ADDR_GAIN_MIN: apb_read_data = APB_DATA_W'(cfg_q.gain_min);
        ADDR_GAIN_MAX: apb_read_data = APB_DATA_W'(cfg_q.gain_max);
        ADDR_CAP_CFG: apb_read_data = APB_DATA_W'({cfg_q.cap_set, 2'b00, cfg_q.cap_mode});
        ADDR_CAP_FRAMES: apb_read_data = APB_DATA_W'(cfg_q.cap_frames);
        ADDR_CAP_CMD: apb_read_data = '0;
        ADDR_CAP_STATUS:
        apb_read_data = APB_DATA_W'({
          capture_ctrl_accepted, 8'h00, capture_ctrl_result, 1'b0, capture_ctrl_state
        });
        ADDR_CAP_DISCARDED: apb_read_data = APB_DATA_W'(capture_ctrl_discarded);
        ADDR_CAP_DISCARD_LIMIT: apb_read_data = APB_DATA_W'(cfg_q.cap_discard_limit);
        ADDR_DARK_DISTANCE: apb_read_data = APB_DATA_W'(cfg_q.dark_distance);
        ADDR_LEAK_THRESHOLD: apb_read_data = APB_DATA_W'(cfg_q.leak_threshold);
        ADDR_LEAK_COUNT: apb_read_data = APB_DATA_W'(cfg_q.leak_count);
        ADDR_REJECT_LIMIT: apb_read_data = APB_DATA_W'(cfg_q.reject_limit);
        ADDR_FLAT_TARGET: apb_read_data = APB_DATA_W'(cfg_q.flat_target);
        ADDR_FLAT_MIN: apb_read_data = APB_DATA_W'(cfg_q.flat_min);
        ADDR_TRK_CFG: apb_read_data = APB_DATA_W'({cfg_q.trk_interval, 4'h0, cfg_q.trk_shift});
        ADDR_TRK_OFS_LIMIT: apb_read_data = APB_DATA_W'(cfg_q.trk_ofs_limit);
        ADDR_TRK_INJ_LIMIT: apb_read_data = APB_DATA_W'(cfg_q.trk_inj_limit);
        ADDR_TRK_OFS_STEP: apb_read_data = APB_DATA_W'(cfg_q.trk_ofs_step);
        ADDR_TRK_GAIN_STEP: apb_read_data = APB_DATA_W'(cfg_q.trk_gain_step);
        ADDR_TRK_GAIN_MIN: apb_read_data = APB_DATA_W'(cfg_q.trk_gain_min);
        ADDR_TRK_GAIN_MAX: apb_read_data = APB_DATA_W'(cfg_q.trk_gain_max);
        ADDR_TRK_INJ_TARGET: apb_read_data = APB_DATA_W'(cfg_q.trk_inj_target);
        ADDR_TRK_INJ_RECIP: apb_read_data = cfg_q.trk_inj_recip;
        ADDR_TRK_STATUS:
        apb_read_data = APB_DATA_W'({tracker_ctrl_swap_pending, tracker_ctrl_walking});
        ADDR_IRQ_STATUS: apb_read_data = irq_status_q;
        ADDR_IRQ_ENABLE: apb_read_data = irq_enable_q;
        default: apb_addr_hit = 1'b0;
      endcase
    end
  end

  // Issue command pulses in the completing cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_valid_s1     <= 1'b0;
      complete_valid_s1 <= 1'b0;
      capture_arm_s1    <= 1'b0;
      capture_abort_s1  <= 1'b0;
    end else begin
      swap_valid_s1     <= apb_write_ok && apb_addr == ADDR_SWAP && write_tables != '0;
      complete_valid_s1 <= apb_write_ok && apb_addr == ADDR_COMPLETE && write_tables != '0;
      capture_arm_s1    <= apb_write_ok && apb_addr == ADDR_CAP_CMD && pwdata[0];
      capture_abort_s1  <= apb_write_ok && apb_addr == ADDR_CAP_CMD && pwdata[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_tables_s1 <= '0;
    end else if (apb_write_ok && apb_addr == ADDR_SWAP) begin
      swap_tables_s1 <= write_tables;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_tables_s1 <= '0;
    end else if (apb_write_ok && apb_addr == ADDR_COMPLETE) begin
      complete_tables_s1 <= write_tables;
    end
  end

  // Write the configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= CFG_RESET;
    end else if (write_valid_s1) begin
      case (write_addr_s1)
        ADDR_CTRL: begin
          cfg_q.enable <= write_data_s1[0];
          cfg_q.track_enable <= write_data_s1[1];
          cfg_q.interp_enable <= write_data_s1[2];
        end
        ADDR_SAT_LEVEL: cfg_q.sat_level <= write_data_s1[CODE_W-1:0];
        ADDR_STUCK_VIEWS: cfg_q.stuck_views <= write_data_s1[4:0];
        ADDR_GAIN_MIN: cfg_q.gain_min <= write_data_s1[GAIN_W-1:0];
        ADDR_GAIN_MAX: cfg_q.gain_max <= write_data_s1[GAIN_W-1:0];
        ADDR_CAP_CFG: begin
          cfg_q.cap_mode <= cap_mode_e'(write_data_s1[1:0]);
          cfg_q.cap_set  <= write_data_s1[4];
        end
        ADDR_CAP_FRAMES: cfg_q.cap_frames <= write_data_s1[FRAMES_W-1:0];
        ADDR_CAP_DISCARD_LIMIT: cfg_q.cap_discard_limit <= write_data_s1[FRAMES_W-1:0];
        ADDR_DARK_DISTANCE: cfg_q.dark_distance <= write_data_s1[DIST_W-1:0];
        ADDR_LEAK_THRESHOLD: cfg_q.leak_threshold <= write_data_s1[DIST_W-1:0];
        ADDR_LEAK_COUNT: cfg_q.leak_count <= write_data_s1[10:0];
        ADDR_REJECT_LIMIT: cfg_q.reject_limit <= write_data_s1[ACC_REJECT_W-1:0];
        ADDR_FLAT_TARGET: cfg_q.flat_target <= write_data_s1[CODE_W-1:0];
        ADDR_FLAT_MIN: cfg_q.flat_min <= write_data_s1[CODE_W-1:0];

        // Keep the interval odd so the reference channels visit every slice
        ADDR_TRK_CFG: begin
          cfg_q.trk_shift <= write_data_s1[3:0];
          cfg_q.trk_interval <= write_data_s1[15:8] | 8'h01;
        end

        ADDR_TRK_OFS_LIMIT:  cfg_q.trk_ofs_limit <= write_data_s1[19:0];
        ADDR_TRK_INJ_LIMIT:  cfg_q.trk_inj_limit <= write_data_s1[19:0];
        ADDR_TRK_OFS_STEP:   cfg_q.trk_ofs_step <= write_data_s1[SOFS_W-1:0];
        ADDR_TRK_GAIN_STEP:  cfg_q.trk_gain_step <= write_data_s1[SGAIN_W-1:0];
        ADDR_TRK_GAIN_MIN:   cfg_q.trk_gain_min <= write_data_s1[SGAIN_W-1:0];
        ADDR_TRK_GAIN_MAX:   cfg_q.trk_gain_max <= write_data_s1[SGAIN_W-1:0];
        ADDR_TRK_INJ_TARGET: cfg_q.trk_inj_target <= write_data_s1[CODE_W-1:0];
        ADDR_TRK_INJ_RECIP:  cfg_q.trk_inj_recip <= write_data_s1;
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_valid_s1 && write_addr_s1 == ADDR_IRQ_ENABLE) begin
      irq_enable_q <= write_data_s1;
    end
  end

  // Set interrupt status from events, clear on write of 1
  // An event in the cycle of the clearing write sets its bit again.
  assign irq_clear = (write_valid_s1 && write_addr_s1 == ADDR_IRQ_STATUS) ? write_data_s1 : '0;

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

  // Event counters
  assign counter_clear_valid = write_valid_s1 &&
      write_addr_s1[APB_ADDR_W-1:COUNT_BLOCK_LSB] == COUNT_BLOCK;
  assign counter_clear_index = write_addr_s1[COUNT_BLOCK_LSB-1:2];

  // Add the number of missing views, and one for every other event
  always_comb begin
    counter_amounts = '0;
    counter_amounts[EVT_MISSING] = ingest_ctrl_missing;
  end

  vhc_event_counters #(
      .NUM_COUNTERS(EVENTS),
      .COUNT_W     (COUNT_W),
      .AMOUNT_W    (VIEW_W),
      .AMOUNT_MASK (AMOUNT_MASK)
  ) u_counters (
      .clk         (clk),
      .rst_n       (rst_n),
      .event_pulse (unit_ctrl_events),
      .event_amount(counter_amounts),
      .clear_valid (counter_clear_valid),
      .clear_index (counter_clear_index),
      .counts      (counter_counts)
  );

  // Outputs
  assign ctrl_cfg = cfg_q;
  assign ctrl_table_swap_valid = swap_valid_s1;
  assign ctrl_table_swap_tables = swap_tables_s1;
  assign ctrl_table_complete_valid = complete_valid_s1;
  assign ctrl_table_complete_tables = complete_tables_s1;
  assign ctrl_capture_arm = capture_arm_s1;
  assign ctrl_capture_abort = capture_abort_s1;
  assign irq = irq_q;

endmodule
