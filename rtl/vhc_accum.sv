// Capture accumulator

module vhc_accum
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_CONV = 512,
    parameter int unsigned PASS_LAT = 4
) (
    input logic clk,
    input logic rst_n,

    // Sample updates
    input logic                        engine_accum_valid,
    input logic        [   CHAN_W-1:0] engine_accum_chan,
    input logic                        engine_accum_include,
    input logic                        engine_accum_reject,
    input logic                        engine_accum_sticky,
    input logic signed [ACC_SUM_W-1:0] engine_accum_value,
    input logic                        capture_accum_first,
    input logic                        capture_accum_minimum,

    // Frame end
    input logic capture_accum_end_valid,
    input logic capture_accum_commit,

    // Pass read
    input  logic                           engine_accum_pass_valid,
    input  logic        [      CHAN_W-1:0] engine_accum_pass_chan,
    output logic                           accum_engine_pass_valid,
    output logic        [      CHAN_W-1:0] accum_engine_pass_chan,
    output logic signed [   ACC_SUM_W-1:0] accum_engine_pass_sum,
    output logic        [ACC_REJECT_W-1:0] accum_engine_pass_count,
    output logic                           accum_engine_pass_sticky,

    output logic accum_capture_busy
);

  localparam int unsigned NUM_CHAN = NUM_CONV * CHAN_PER_CONV;
  localparam int unsigned HALF_CHAN = NUM_CHAN / 2;
  localparam int unsigned ADDR_W = $clog2(HALF_CHAN);
  localparam int unsigned BANKS = 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned READ_STAGES = 4;
  localparam int unsigned STAGES = 5;

  localparam logic signed [ACC_SUM_W-1:0] SUM_MAX = {1'b0, {(ACC_SUM_W - 1) {1'b1}}};
  localparam logic signed [ACC_SUM_W-1:0] SUM_MIN = {1'b1, {(ACC_SUM_W - 1) {1'b0}}};

  typedef struct packed {
    logic                        sticky;
    logic [ACC_REJECT_W-1:0]     count;
    logic signed [ACC_SUM_W-1:0] sum;
  } word_t;

  // Operation carried from the request to the write
  typedef struct packed {
    logic sample;
    logic                        commit;
    logic                        pass;
    logic                        first;
    logic                        minimum;
    logic                        accumulate;
    logic                        reject;
    logic                        sticky;
    logic                        half;
    logic                        bank;
    logic [ADDR_W-1:0]           addr;
    logic [CHAN_W-1:0]           chan;
    logic signed [ACC_SUM_W-1:0] value;
  } op_t;

  // Fields that reach the update stage
  typedef struct packed {
    logic sample;
    logic                        commit;
    logic                        minimum;
    logic                        accumulate;
    logic                        reject;
    logic                        sticky;
    logic                        half;
    logic                        bank;
    logic [ADDR_W-1:0]           addr;
    logic signed [ACC_SUM_W-1:0] value;
  } update_op_t;

  // Fields that reach the write stage
  typedef struct packed {
    logic sample;
    logic              commit;
    logic              half;
    logic              bank;
    logic [ADDR_W-1:0] addr;
  } write_t;

  if (NUM_CONV < 2 || NUM_CONV > MAX_CONV || NUM_CONV % 2 != 0) begin : g_conv_check
    $error("vhc_accum: NUM_CONV must be even, 2 to 512");
  end

  if (PASS_LAT != READ_STAGES) begin : g_latency_check
    $error("vhc_accum: PASS_LAT must equal the pass read latency of four cycles");
  end

  if (RAM_RD_LAT != 2) begin : g_ram_check
    $error("vhc_accum: the stage plan assumes RAM_RD_LAT of 2");
  end

  op_t                                   op_next;
  logic                                  upper_next;
  logic        [   STAGES:1]             stage_valid;
  op_t                                   op_s1;
  logic                                  bank_s1;
  op_t                                   op_s2;
  op_t                                   op_s3;
  update_op_t                            op_s4;
  write_t                                op_s5;

  logic        [  BANKS-1:0]             committed;
  logic                                  read_s1;
  logic        [  BANKS-1:0][HALVES-1:0] read_request;
  logic        [  BANKS-1:0][HALVES-1:0] write_request;
  logic        [  BANKS-1:0][HALVES-1:0] ram_ce;
  logic        [ ADDR_W-1:0]             ram_addr      [BANKS][HALVES];
  word_t                                 ram_rdata     [BANKS][HALVES];

  word_t                                 empty_s3;
  word_t                                 read_word_s3;
  word_t                                 base_s4;
  logic signed [ACC_SUM_W:0]             sum_wide_s4;
  logic signed [ACC_SUM_W:0]             total_s4;
  logic                                  below_s4;
  word_t                                 update_s4;
  logic signed [ACC_SUM_W:0]             total_s5;
  word_t                                 update_s5;
  word_t                                 write_word_s5;
  logic                                  write_s5;

  // Decode the request, one source per cycle
  assign upper_next = engine_accum_pass_valid ? engine_accum_pass_chan >= CHAN_W'(HALF_CHAN)
      : engine_accum_chan >= CHAN_W'(HALF_CHAN);

  always_comb begin
    op_next = '0;
    op_next.sample = engine_accum_valid;
    op_next.commit = capture_accum_end_valid && capture_accum_commit;
    op_next.pass = engine_accum_pass_valid;
    op_next.first = capture_accum_first;
    op_next.minimum = capture_accum_minimum;
    op_next.accumulate = engine_accum_include;
    op_next.reject = engine_accum_reject;
    op_next.sticky = engine_accum_sticky;
    op_next.half = upper_next;
    op_next.chan = engine_accum_pass_valid ? engine_accum_pass_chan : engine_accum_chan;
    op_next.addr = upper_next ? ADDR_W'(op_next.chan - CHAN_W'(HALF_CHAN)) : ADDR_W'(op_next.chan);
    op_next.value = engine_accum_value;
  end

  // Advance stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {
        stage_valid[STAGES-1:1],
        engine_accum_valid || capture_accum_end_valid || engine_accum_pass_valid
      };
    end
  end

  // Stage 1: read the committed bank of the half
  // The first accepted frame skips the read, because its base word is empty.
  always_ff @(posedge clk) begin
    if (engine_accum_valid || capture_accum_end_valid || engine_accum_pass_valid) begin
      op_s1 <= op_next;
    end
  end

  assign read_s1 = stage_valid[1] && ((op_s1.sample && !op_s1.first) || op_s1.pass);
  assign bank_s1 = committed[op_s1.half];

  // Carry the operation to the write
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      op_s2      <= op_s1;
      op_s2.bank <= bank_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      op_s3 <= op_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      op_s4 <= '{
          sample : op_s3.sample,
          commit: op_s3.commit,
          minimum: op_s3.minimum,
          accumulate: op_s3.accumulate,
          reject: op_s3.reject,
          sticky: op_s3.sticky,
          half: op_s3.half,
          bank: op_s3.bank,
          addr: op_s3.addr,
          value: op_s3.value
      };
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      op_s5 <= '{
          sample : op_s4.sample,
          commit: op_s4.commit,
          half: op_s4.half,
          bank: op_s4.bank,
          addr: op_s4.addr
      };
    end
  end

  // Flip the committed bank of each half after its last write
  // The lower half finished its writes long before the trailer, so it flips at stage 1, ahead of
  // the next frame's first read. The upper half flips at stage 5, after the frame's last write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed <= '0;
    end else begin
      if (stage_valid[1] && op_s1.commit) begin
        committed[0] <= !committed[0];
      end
      if (stage_valid[5] && op_s5.commit) begin
        committed[1] <= !committed[1];
      end
    end
  end

  // Bank memories, two halves per bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar half = 0; half < HALVES; half++) begin : g_half
      assign read_request[bank][half] = read_s1 && bank_s1 == 1'(bank) && op_s1.half == 1'(half);
      assign write_request[bank][half] = write_s5 && op_s5.bank != 1'(bank)
          && op_s5.half == 1'(half);
      assign ram_ce[bank][half] = read_request[bank][half] || write_request[bank][half];
      assign ram_addr[bank][half] = write_request[bank][half] ? op_s5.addr : op_s1.addr;

      vhc_ram_sp #(
          .DEPTH(HALF_CHAN),
          .WIDTH(ACC_W)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .ce   (ram_ce[bank][half]),
          .we   (write_request[bank][half]),
          .addr (ram_addr[bank][half]),
          .wdata(write_word_s5),
          .rdata(ram_rdata[bank][half])
      );
    end
  end

  // Stage 3: pick the read word or the empty word
  assign empty_s3 = '{sticky: 1'b0, count: '0, sum: op_s3.minimum ? SUM_MAX : '0};
  assign read_word_s3 = ram_rdata[op_s3.bank][op_s3.half];

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      base_s4 <= (op_s3.sample && op_s3.first) ? empty_s3 : read_word_s3;
    end
  end

  // Stage 4: add or take the minimum, count the reject, set the sticky flag
  assign sum_wide_s4 = (ACC_SUM_W + 1)'(base_s4.sum) + (ACC_SUM_W + 1)'(op_s4.value);
  assign below_s4 = op_s4.value < base_s4.sum;

  always_comb begin
    total_s4 = (ACC_SUM_W + 1)'(base_s4.sum);
    if (op_s4.accumulate) begin
      if (!op_s4.minimum) begin
        total_s4 = sum_wide_s4;
      end else if (below_s4) begin
        total_s4 = (ACC_SUM_W + 1)'(op_s4.value);
      end
    end
  end

  always_comb begin
    update_s4 = base_s4;
    if (op_s4.reject && base_s4.count != '1) begin
      update_s4.count = base_s4.count + 1'b1;
    end
    if (op_s4.sticky) begin
      update_s4.sticky = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      total_s5  <= total_s4;
      update_s5 <= update_s4;
    end
  end

  // Stage 5: saturate and write the other bank
  assign write_s5 = stage_valid[5] && op_s5.sample;

  always_comb begin
    write_word_s5 = update_s5;
    write_word_s5.sum = total_s5[ACC_SUM_W-1:0];
    if (total_s5[ACC_SUM_W] != total_s5[ACC_SUM_W-1]) begin
      write_word_s5.sum = total_s5[ACC_SUM_W] ? SUM_MIN : SUM_MAX;
    end
  end

  // Answer pass reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accum_engine_pass_valid <= 1'b0;
    end else begin
      accum_engine_pass_valid <= stage_valid[3] && op_s3.pass;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3] && op_s3.pass) begin
      accum_engine_pass_chan   <= op_s3.chan;
      accum_engine_pass_sum    <= read_word_s3.sum;
      accum_engine_pass_count  <= read_word_s3.count;
      accum_engine_pass_sticky <= read_word_s3.sticky;
    end
  end

  assign accum_capture_busy = |stage_valid;

endmodule
