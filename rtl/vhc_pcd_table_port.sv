// Photon-counting table register port

module vhc_pcd_table_port
  import vhc_pcd_pkg::*;
#(
    parameter  int unsigned MAX_PIXELS        = 16384,
    localparam int unsigned PIXEL_WORD_ADDR_W = $clog2(MAX_PIXELS) - 1,
    localparam int unsigned PIXEL_WORD_W      = 2 * PCD_PIXEL_ENTRY_W,
    localparam int unsigned COEF_INDEX_W      = $clog2(PCD_COEFS)
) (
    input logic clk,
    input logic rst_n,

    input  logic                                    ctrl_table_request_valid,
    input  pcd_table_request_t                      ctrl_table_request,
    output logic                                    table_ctrl_response_valid,
    output logic               [PCD_APB_DATA_W-1:0] table_ctrl_rdata,
    output logic                                    table_ctrl_error,

    input logic                                             active_set,
    input logic                                             swap_pending,
    input logic                                             shadow_busy,
    input logic            [PCD_SETS-1:0]                   set_valid,
    input logic            [PCD_SETS-1:0][  PCD_WORD_W-1:0] table_ids,
    input pcd_coef_set_t   [PCD_SETS-1:0]                   coef_sets,
    input logic            [PCD_SETS-1:0][PIXEL_WORD_W-1:0] pixel_bank_rdata,
    input pcd_curve_word_t [PCD_SETS-1:0]                   curve_bank_rdata,

    output logic                                    port_set,
    output logic                                    port_swap_request,
    output logic                                    port_valid_write,
    output logic                                    port_valid_value,
    output logic                                    port_id_write,
    output logic            [       PCD_WORD_W-1:0] port_id_value,
    output logic                                    port_coef_write,
    output logic            [     COEF_INDEX_W-1:0] port_coef_index,
    output pcd_coef_t                               port_coef_value,
    output logic                                    port_pixel_enable,
    output logic                                    port_pixel_write,
    output logic                                    port_pixel_set,
    output logic            [PIXEL_WORD_ADDR_W-1:0] port_pixel_address,
    output logic            [     PIXEL_WORD_W-1:0] port_pixel_wdata,
    output logic                                    port_curve_enable,
    output logic                                    port_curve_write,
    output logic            [    PCD_SEGMENT_W-1:0] port_curve_segment,
    output pcd_curve_word_t                         port_curve_wdata
);

  localparam int unsigned WORD_POSITIONS = 2 * PCD_THRESHOLDS;
  localparam int unsigned POSITION_W = $clog2(WORD_POSITIONS);
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORD_POSITIONS - 1);
  localparam int unsigned SELECT_W = 2;
  localparam logic [SELECT_W-1:0] TABLE_SEL_UNUSED = 2'd3;

  typedef enum logic [2:0] {
    TARGET_TABLE_ID        = 3'd0,
    TARGET_ACTIVE_TABLE_ID = 3'd1,
    TARGET_SWAP            = 3'd2,
    TARGET_TABLE_SEL       = 3'd3,
    TARGET_TABLE_ADDR      = 3'd4,
    TARGET_TABLE_DATA      = 3'd5,
    TARGET_TABLE_VALID     = 3'd6,
    TARGET_NONE            = 3'd7
  } target_e;

  // Decoded request, with the decision taken in its arrival cycle
  typedef struct packed {
    target_e                   target;
    logic                      write;
    logic [PCD_APB_DATA_W-1:0] wdata;
    logic                      refused;
    logic                      set;
    logic                      swap_new;
  } request_t;

  // Answer waiting for bank read data
  typedef struct packed {
    logic                         refused;
    logic [PCD_APB_DATA_W-1:0]    rdata;
    logic                         pixel_read;
    logic                         pixel_write;
    logic                         swap;
    logic                         curve_read;
    logic                         set;
    logic                         half;
    logic [POSITION_W-1:0]        position;
    logic [PIXEL_WORD_ADDR_W-1:0] address;
    pcd_pixel_entry_t             entry;
  } answer_t;

  // Stage s0: decode and decide
  target_e                                                  target_in;
  logic                                                     blocked;
  logic                                                     address_in_range;
  logic                                                     refused_in;
  request_t                                                 request_in;

  // Stage s1: registers, staging and bank access
  logic                                                     request_valid_s1;
  request_t                                                 request_s1;
  logic                                                     accepted_s1;
  logic                                                     data_access_s1;
  logic                                                     data_write_s1;
  logic                                                     pixel_access_s1;
  logic                                                     curve_access_s1;
  logic             [      POSITION_W-1:0]                  position_s1;
  logic             [  PCD_APB_DATA_W-1:0]                  rdata_s1;
  answer_t                                                  answer_s1;
  logic             [        SELECT_W-1:0]                  table_sel;
  logic             [PCD_TABLE_ADDR_W-1:0]                  table_addr;
  logic             [  WORD_POSITIONS-2:0][PCD_CURVE_W-1:0] curve_staging;
  logic             [       PCD_COEFS-1:0][ PCD_COEF_W-1:0] coef_words_s1;

  // Stages s2 and s3: bank read data
  logic                                                     request_valid_s2;
  answer_t                                                  answer_s2;
  logic                                                     request_valid_s3;
  answer_t                                                  answer_s3;
  logic             [    PIXEL_WORD_W-1:0]                  pixel_word_s3;
  pcd_pixel_entry_t                                         pixel_entry_s3;
  logic             [PCD_CURVE_WORD_W-1:0]                  curve_word_s3;
  logic             [     PCD_CURVE_W-1:0]                  curve_field_s3;
  logic             [  PCD_APB_DATA_W-1:0]                  rdata_s3;
  logic                                                     pixel_write_s3;
  logic                                                     swap_s1;
  logic                                                     swap_s4;

  // Only the word address of a request is read
  // verilator lint_off UNUSEDSIGNAL
  logic             [  PCD_APB_ADDR_W-1:0]                  request_addr;
  // verilator lint_on UNUSEDSIGNAL

  if (MAX_PIXELS < 4 || 2 ** $clog2(MAX_PIXELS) != MAX_PIXELS) begin : g_pixels_check
    $error("vhc_pcd_table_port: MAX_PIXELS must be a power of two of at least 4");
  end

  // Decode the register
  assign request_addr = ctrl_table_request.addr;

  always_comb begin
    case (request_addr[PCD_APB_ADDR_W-1:2])
      PCD_REG_TABLE_ID[PCD_APB_ADDR_W-1:2]:        target_in = TARGET_TABLE_ID;
      PCD_REG_ACTIVE_TABLE_ID[PCD_APB_ADDR_W-1:2]: target_in = TARGET_ACTIVE_TABLE_ID;
      PCD_REG_SWAP[PCD_APB_ADDR_W-1:2]:            target_in = TARGET_SWAP;
      PCD_REG_TABLE_SEL[PCD_APB_ADDR_W-1:2]:       target_in = TARGET_TABLE_SEL;
      PCD_REG_TABLE_ADDR[PCD_APB_ADDR_W-1:2]:      target_in = TARGET_TABLE_ADDR;
      PCD_REG_TABLE_DATA[PCD_APB_ADDR_W-1:2]:      target_in = TARGET_TABLE_DATA;
      PCD_REG_TABLE_VALID[PCD_APB_ADDR_W-1:2]:     target_in = TARGET_TABLE_VALID;
      default:                                     target_in = TARGET_NONE;
    endcase
  end

  // Check the table address against the selected table
  always_comb begin
    case (table_sel)
      PCD_TABLE_PIXEL: address_in_range = 32'(table_addr) < MAX_PIXELS;
      PCD_TABLE_CURVE: address_in_range = 32'(table_addr) < PCD_CURVE_WORDS;
      PCD_TABLE_COEF:  address_in_range = 32'(table_addr) < PCD_COEFS;
      default:         address_in_range = 1'b0;
    endcase
  end

  // Decide refusals
  // The decision uses the state of the arrival cycle, so a request that meets a header taking
  // a pending swap is refused even though the swap is no longer pending when it is carried out.
  assign blocked = shadow_busy || swap_pending;

  always_comb begin
    case (target_in)
      TARGET_TABLE_ID: refused_in = ctrl_table_request.write && blocked;
      TARGET_SWAP:
      refused_in = ctrl_table_request.write && ctrl_table_request.wdata[0]
          && (!set_valid[!active_set] || shadow_busy);
      TARGET_TABLE_SEL:
      refused_in = ctrl_table_request.write
          && (ctrl_table_request.wdata[SELECT_W-1:0] == TABLE_SEL_UNUSED);
      TARGET_TABLE_DATA: refused_in = blocked || !address_in_range;
      TARGET_TABLE_VALID: refused_in = ctrl_table_request.write && blocked;
      TARGET_NONE: refused_in = 1'b1;
      default: refused_in = 1'b0;
    endcase
  end

  assign request_in = '{
          target: target_in,
          write: ctrl_table_request.write,
          wdata: ctrl_table_request.wdata,
          refused: refused_in,
          set: !active_set,
          swap_new: !swap_pending
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_s1 <= 1'b0;
    end else begin
      request_valid_s1 <= ctrl_table_request_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_table_request_valid) begin
      request_s1 <= request_in;
    end
  end

  // Classify the accepted request
  assign accepted_s1 = request_valid_s1 && !request_s1.refused;
  assign data_access_s1 = accepted_s1 && (request_s1.target == TARGET_TABLE_DATA);
  assign data_write_s1 = data_access_s1 && request_s1.write;
  assign pixel_access_s1 = data_access_s1 && (table_sel == PCD_TABLE_PIXEL);
  assign curve_access_s1 = data_access_s1 && (table_sel == PCD_TABLE_CURVE);
  assign position_s1 = table_addr[POSITION_W-1:0];

  // Hold the table selection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_sel <= PCD_TABLE_PIXEL;
    end else if (accepted_s1 && request_s1.write && (request_s1.target == TARGET_TABLE_SEL)) begin
      table_sel <= request_s1.wdata[SELECT_W-1:0];
    end
  end

  // Hold and advance the table address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_addr <= '0;
    end else if (accepted_s1 && request_s1.write && (request_s1.target == TARGET_TABLE_ADDR)) begin
      table_addr <= request_s1.wdata[PCD_TABLE_ADDR_W-1:0];
    end else if (data_access_s1) begin
      table_addr <= table_addr + 1'b1;
    end
  end

  // Collect curve words until the last word of a segment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      curve_staging <= '0;
    end else if (curve_access_s1 && request_s1.write && (position_s1 != LAST_POSITION)) begin
      curve_staging[position_s1] <= request_s1.wdata[PCD_CURVE_W-1:0];
    end
  end

  // Issue commands to the shadow set
  assign port_set = request_s1.set;
  assign port_valid_write = accepted_s1 && request_s1.write
      && (request_s1.target inside {TARGET_TABLE_ID, TARGET_TABLE_DATA, TARGET_TABLE_VALID});
  assign port_valid_value = (request_s1.target == TARGET_TABLE_VALID) && request_s1.wdata[0];
  assign port_id_write = accepted_s1 && request_s1.write && (request_s1.target == TARGET_TABLE_ID);
  assign port_id_value = request_s1.wdata;
  assign port_coef_write = data_write_s1 && (table_sel == PCD_TABLE_COEF);
  assign port_coef_index = table_addr[COEF_INDEX_W-1:0];
  assign port_coef_value = request_s1.wdata[PCD_COEF_W-1:0];

  // Access the curve bank
  // A curve bank word is written only whole, so words 0 to 6 of a segment only fill the staging
  // register and word 7 writes the segment.
  assign port_curve_enable = curve_access_s1 && (!request_s1.write || (position_s1 == LAST_POSITION));
  assign port_curve_write = request_s1.write;
  assign port_curve_segment = table_addr[POSITION_W+:PCD_SEGMENT_W];
  assign port_curve_wdata = {request_s1.wdata[PCD_CURVE_W-1:0], curve_staging};

  // Access the pixel bank
  // Two pixels share a bank word, so a pixel write reads the word and writes it back two
  // cycles later with one half replaced. Nothing else reaches the shadow bank in between.
  assign pixel_write_s3 = request_valid_s3 && answer_s3.pixel_write;
  assign port_pixel_enable = pixel_access_s1 || pixel_write_s3;
  assign port_pixel_write = pixel_write_s3;
  assign port_pixel_set = pixel_write_s3 ? answer_s3.set : request_s1.set;
  assign port_pixel_address = pixel_write_s3 ? answer_s3.address : table_addr[PIXEL_WORD_ADDR_W:1];
  assign port_pixel_wdata = answer_s3.half ? {answer_s3.entry, pixel_word_s3[PCD_PIXEL_ENTRY_W-1:0]}
      : {pixel_word_s3[PIXEL_WORD_W-1:PCD_PIXEL_ENTRY_W], answer_s3.entry};

  // Request the swap as the access completes
  // The access completes in the cycle after the response, and a header in that cycle or earlier
  // must leave the swap alone, so the request reaches the set state at the end of that cycle. A
  // SWAP that found a swap already pending changes nothing, judged by its arrival cycle because
  // a header can take the pending swap while the access is under way.
  assign swap_s1 = accepted_s1 && request_s1.write && (request_s1.target == TARGET_SWAP)
      && request_s1.wdata[0] && request_s1.swap_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_s4           <= 1'b0;
      port_swap_request <= 1'b0;
    end else begin
      swap_s4           <= request_valid_s3 && answer_s3.swap;
      port_swap_request <= swap_s4;
    end
  end

  // Read registers held in flops
  assign coef_words_s1 = coef_sets[request_s1.set];

  always_comb begin
    rdata_s1 = '0;
    if (accepted_s1 && !request_s1.write) begin
      case (request_s1.target)
        TARGET_TABLE_ID:        rdata_s1 = table_ids[request_s1.set];
        TARGET_ACTIVE_TABLE_ID: rdata_s1 = table_ids[!request_s1.set];
        TARGET_TABLE_SEL:       rdata_s1[SELECT_W-1:0] = table_sel;
        TARGET_TABLE_ADDR:      rdata_s1[PCD_TABLE_ADDR_W-1:0] = table_addr;
        TARGET_TABLE_DATA: begin
          if (table_sel == PCD_TABLE_COEF) begin
            rdata_s1[PCD_COEF_W-1:0] = coef_words_s1[table_addr[COEF_INDEX_W-1:0]];
          end
        end
        TARGET_TABLE_VALID:     rdata_s1[0] = set_valid[request_s1.set];
        default:                rdata_s1 = '0;
      endcase
    end
  end

  assign answer_s1 = '{
          refused: request_s1.refused,
          rdata: rdata_s1,
          pixel_read: pixel_access_s1 && !request_s1.write,
          pixel_write: pixel_access_s1 && request_s1.write,
          swap: swap_s1,
          curve_read: curve_access_s1 && !request_s1.write,
          set: request_s1.set,
          half: table_addr[0],
          position: position_s1,
          address: table_addr[PIXEL_WORD_ADDR_W:1],
          entry: request_s1.wdata[PCD_PIXEL_ENTRY_W-1:0]
      };

  // Wait for bank read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_s2 <= 1'b0;
      request_valid_s3 <= 1'b0;
    end else begin
      request_valid_s2 <= request_valid_s1;
      request_valid_s3 <= request_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid_s1) begin
      answer_s2 <= answer_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (request_valid_s2) begin
      answer_s3 <= answer_s2;
    end
  end

  // Pick the read word
  assign pixel_word_s3 = pixel_bank_rdata[answer_s3.set];
  assign pixel_entry_s3 = answer_s3.half ? pixel_word_s3[PIXEL_WORD_W-1:PCD_PIXEL_ENTRY_W]
      : pixel_word_s3[PCD_PIXEL_ENTRY_W-1:0];
  assign curve_word_s3 = curve_bank_rdata[answer_s3.set];
  assign curve_field_s3 = curve_word_s3[answer_s3.position*PCD_CURVE_W+:PCD_CURVE_W];

  always_comb begin
    rdata_s3 = answer_s3.rdata;
    if (answer_s3.pixel_read) begin
      rdata_s3 = PCD_APB_DATA_W'(pixel_entry_s3);
    end else if (answer_s3.curve_read) begin
      rdata_s3 = PCD_APB_DATA_W'(curve_field_s3);
    end
  end

  // Answer the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_ctrl_response_valid <= 1'b0;
    end else begin
      table_ctrl_response_valid <= request_valid_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_ctrl_rdata <= '0;
      table_ctrl_error <= 1'b0;
    end else if (request_valid_s3) begin
      table_ctrl_rdata <= rdata_s3;
      table_ctrl_error <= answer_s3.refused;
    end
  end

endmodule
