// Sample ring and option queue

module vhc_pc_select_ring
  import vhc_pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           predict_select_valid,
    // Force RAW and block position are the cost side's business
    // verilator lint_off UNUSEDSIGNAL
    input pc_resid_item_t predict_select_item,
    // verilator lint_on UNUSEDSIGNAL

    input logic                      cost_ring_option_valid,
    input logic [   PC_OPTION_W-1:0] cost_ring_option,
    input logic                      cost_ring_block_short,
    input logic [PC_SHORT_LEN_W-1:0] cost_ring_short_len,
    input logic                      cost_ring_side_same,

    output logic         select_code_valid,
    output pc_sel_item_t select_code_item
);

  localparam int unsigned RING_ADDR_W = $clog2(PC_RING_DEPTH);
  localparam int unsigned RING_COUNT_W = $clog2(PC_RING_DEPTH + 1);
  localparam int unsigned QUEUE_ADDR_W = $clog2(PC_OPTION_QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(PC_OPTION_QUEUE_DEPTH + 1);
  localparam int unsigned AUX_W = $bits(pc_close_t);
  localparam logic [PC_SHORT_LEN_W-1:0] LAST_POS = PC_SHORT_LEN_W'(PC_BLOCK_LEN - 1);

  if (2 ** RING_ADDR_W != PC_RING_DEPTH || 2 ** QUEUE_ADDR_W != PC_OPTION_QUEUE_DEPTH)
  begin : g_depth_check
    $error("vhc_pc_select_ring: ring and option queue depths must be powers of two");
  end

  if (AUX_W < PC_ROW_LEN_W) begin : g_aux_check
    $error("vhc_pc_select_ring: the close field must hold a row length");
  end

  // A header keeps its row length and a trailer its close field in one shared field
  typedef struct packed {
    pc_kind_e           kind;
    logic [PC_IN_W-1:0] word;
    logic               side_same;
    logic [AUX_W-1:0]   aux;
  } ring_entry_t;

  typedef struct packed {
    logic [PC_OPTION_W-1:0]    option;
    logic                      block_short;
    logic [PC_SHORT_LEN_W-1:0] short_len;
    logic                      side_same;
  } block_option_t;

  localparam int unsigned ENTRY_W = $bits(ring_entry_t);

  // Ring write
  logic                               ring_write;
  ring_entry_t                        ring_wdata;
  logic          [   RING_ADDR_W-1:0] ring_write_ptr;
  logic          [ PC_RING_DEPTH-1:0] ring_sample_flags;

  // Ring read
  logic          [   RING_ADDR_W-1:0] ring_read_ptr;
  logic          [  RING_COUNT_W-1:0] ring_count;
  logic                               ring_head_valid;
  logic                               ring_head_sample;
  logic                               ring_read;
  logic                               sample_read;
  logic          [PC_SHORT_LEN_W-1:0] read_fill;
  logic          [PC_SHORT_LEN_W-1:0] block_last_pos;
  logic                               block_last_read;
  logic          [       ENTRY_W-1:0] ring_rdata;

  // Option queue
  block_option_t                      queue_entries     [PC_OPTION_QUEUE_DEPTH];
  logic          [  QUEUE_ADDR_W-1:0] queue_write_ptr;
  logic          [  QUEUE_ADDR_W-1:0] queue_read_ptr;
  logic          [ QUEUE_COUNT_W-1:0] queue_count;
  logic                               queue_push;
  logic                               queue_pop;
  logic                               queue_head_valid;
  block_option_t                      queue_head;

  // Read pipeline
  logic                               read_valid_s1;
  logic                               read_first_s1;
  block_option_t                      read_option_s1;
  logic                               read_valid_s2;
  logic                               read_first_s2;
  block_option_t                      read_option_s2;
  ring_entry_t                        entry_s2;
  pc_sel_item_t                       item_s2;

  // Build ring entry
  assign ring_write = predict_select_valid;

  always_comb begin
    ring_wdata.kind = predict_select_item.kind;
    ring_wdata.word = predict_select_item.word;
    ring_wdata.side_same = (predict_select_item.kind == PC_KIND_SAMPLE)
        && predict_select_item.side_same;
    if (predict_select_item.kind == PC_KIND_HEADER) begin
      ring_wdata.aux = AUX_W'(predict_select_item.row_len);
    end else if (predict_select_item.kind == PC_KIND_TRAILER) begin
      ring_wdata.aux = predict_select_item.close;
    end else begin
      ring_wdata.aux = '0;
    end
  end

  // Decide read at head
  // Headers and trailers leave as soon as they reach the head. A sample waits until the option
  // of its block, which is always the oldest block in the queue, has been pushed.
  assign ring_head_valid  = ring_count != '0;
  assign ring_head_sample = ring_sample_flags[ring_read_ptr];
  assign queue_head_valid = queue_count != '0;
  assign queue_head       = queue_entries[queue_read_ptr];
  assign ring_read        = ring_head_valid && (!ring_head_sample || queue_head_valid);
  assign sample_read      = ring_read && ring_head_sample;
  assign block_last_pos   = queue_head.block_short ? queue_head.short_len - 1'b1 : LAST_POS;
  assign block_last_read  = sample_read && (read_fill == block_last_pos);

  // Store entries
  // A sample waits at the head only while its block is the newest one, so the ring then holds
  // that block and the four items that can follow it before its option is pushed, 20 entries.
  vhc_ram_1r1w #(
      .DEPTH(PC_RING_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ring (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ring_read),
      .raddr(ring_read_ptr),
      .rdata(ring_rdata),
      .we   (ring_write),
      .waddr(ring_write_ptr),
      .wdata(ring_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_sample_flags <= '0;
    end else if (ring_write) begin
      ring_sample_flags[ring_write_ptr] <= predict_select_item.kind == PC_KIND_SAMPLE;
    end
  end

  // Advance ring pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_write_ptr <= '0;
    end else if (ring_write) begin
      ring_write_ptr <= ring_write_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_read_ptr <= '0;
    end else if (ring_read) begin
      ring_read_ptr <= ring_read_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_count <= '0;
    end else if (ring_write != ring_read) begin
      ring_count <= ring_write ? ring_count + 1'b1 : ring_count - 1'b1;
    end
  end

  // Count samples read in the head block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_fill <= '0;
    end else if (sample_read) begin
      read_fill <= block_last_read ? '0 : read_fill + 1'b1;
    end
  end

  // Queue options in block order
  // The sample-ring proof shows at most seven blocks open in the 20 entries, so the queue of
  // eight never fills.
  assign queue_push = cost_ring_option_valid;
  assign queue_pop  = block_last_read;

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_entries[queue_write_ptr] <= '{
          option: cost_ring_option,
          block_short: cost_ring_block_short,
          short_len: cost_ring_short_len,
          side_same: cost_ring_side_same
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_ptr <= '0;
    end else if (queue_push) begin
      queue_write_ptr <= queue_write_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_ptr <= '0;
    end else if (queue_pop) begin
      queue_read_ptr <= queue_read_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else if (queue_push != queue_pop) begin
      queue_count <= queue_push ? queue_count + 1'b1 : queue_count - 1'b1;
    end
  end

  // Follow reads through the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_valid_s2 <= 1'b0;
    end else begin
      read_valid_s1 <= ring_read;
      read_valid_s2 <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_read) begin
      read_first_s1  <= sample_read && (read_fill == '0);
      read_option_s1 <= sample_read ? queue_head : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      read_first_s2  <= read_first_s1;
      read_option_s2 <= read_option_s1;
    end
  end

  // Assemble output item
  assign entry_s2 = ring_entry_t'(ring_rdata);

  always_comb begin
    item_s2.kind = entry_s2.kind;
    item_s2.word = entry_s2.word;
    item_s2.side_same = entry_s2.side_same;
    item_s2.block_first = read_first_s2;
    item_s2.option = read_option_s2.option;
    item_s2.block_short = read_option_s2.block_short;
    item_s2.short_len = read_option_s2.short_len;
    item_s2.block_side_same = read_option_s2.side_same;
    item_s2.row_len = (entry_s2.kind == PC_KIND_HEADER) ? entry_s2.aux[PC_ROW_LEN_W-1:0] : '0;
    item_s2.close = (entry_s2.kind == PC_KIND_TRAILER) ? pc_close_t'(entry_s2.aux) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_code_valid <= 1'b0;
    end else begin
      select_code_valid <= read_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s2) begin
      select_code_item <= item_s2;
    end
  end

endmodule
