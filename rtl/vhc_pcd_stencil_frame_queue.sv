// Photon-counting stencil frame queue

module vhc_pcd_stencil_frame_queue #(
    parameter  int unsigned DEPTH   = 1024,
    parameter  int unsigned WIDTH   = 128,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);

  // The head is held in four registers, each taken in order by a push or by a RAM read, so that
  // every stored entry is presented by the time it reaches the head. A read is issued in the
  // cycle after a pop frees a register, and its word is presented three cycles later, as the
  // last of the three entries ahead of it leaves.
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_INDEX_W = $clog2(HEAD_DEPTH);
  localparam int unsigned HEAD_COUNT_W = HEAD_INDEX_W + 1;
  localparam logic [HEAD_COUNT_W-1:0] HEAD_FULL = HEAD_COUNT_W'(HEAD_DEPTH);

  logic                    push_fire;
  logic                    pop_fire;
  logic [     COUNT_W-1:0] count_next;

  // RAM behind the head
  logic [       WIDTH-1:0] ram_rdata;
  logic [     INDEX_W-1:0] ram_write_index;
  logic [     INDEX_W-1:0] ram_read_index;
  logic [       INDEX_W:0] ram_count;
  logic                    ram_write;
  logic                    ram_read;
  logic                    read_valid_s1;
  logic                    read_valid_s2;
  logic [HEAD_INDEX_W-1:0] read_slot_s1;
  logic [HEAD_INDEX_W-1:0] read_slot_s2;

  // Head registers
  logic [       WIDTH-1:0] head_entries    [HEAD_DEPTH];
  logic [  HEAD_DEPTH-1:0] head_filled;
  logic [HEAD_INDEX_W-1:0] head_read_index;
  logic [HEAD_INDEX_W-1:0] head_take_index;
  logic [HEAD_COUNT_W-1:0] head_taken;
  logic                    bypass;
  logic                    head_take;

  if (DEPTH < 2 || DEPTH != 2 ** INDEX_W) begin : g_depth_check
    $error("vhc_pcd_stencil_frame_queue: DEPTH must be a power of two, at least 2");
  end

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Count entries
  always_comb begin
    count_next = count;
    if (push_fire && !pop_fire) begin
      count_next = count + 1'b1;
    end else if (!push_fire && pop_fire) begin
      count_next = count - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push_fire != pop_fire) begin
      count <= count_next;
    end
  end

  // Hold push ready low during reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_ready <= 1'b0;
    end else begin
      push_ready <= count_next != COUNT_W'(DEPTH);
    end
  end

  // Steer a push to the next head register while nothing waits in the RAM, else to the RAM
  assign bypass = push_fire && (ram_count == '0) && (head_taken != HEAD_FULL);
  assign ram_write = push_fire && !bypass;
  assign ram_read = (ram_count != '0) && (head_taken != HEAD_FULL);
  assign head_take = bypass || ram_read;

  vhc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_storage (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ram_read),
      .raddr(ram_read_index),
      .rdata(ram_rdata),
      .we   (ram_write),
      .waddr(ram_write_index),
      .wdata(push_data)
  );

  // Advance RAM pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_index <= '0;
    end else if (ram_write) begin
      ram_write_index <= ram_write_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_index <= '0;
    end else if (ram_read) begin
      ram_read_index <= ram_read_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count <= '0;
    end else if (ram_write && !ram_read) begin
      ram_count <= ram_count + 1'b1;
    end else if (!ram_write && ram_read) begin
      ram_count <= ram_count - 1'b1;
    end
  end

  // Carry each read's head register over the RAM latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_valid_s2 <= 1'b0;
    end else begin
      read_valid_s1 <= ram_read;
      read_valid_s2 <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      read_slot_s1 <= head_take_index;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      read_slot_s2 <= read_slot_s1;
    end
  end

  // Take head registers in order and free them in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_take_index <= '0;
    end else if (head_take) begin
      head_take_index <= head_take_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_read_index <= '0;
    end else if (pop_fire) begin
      head_read_index <= head_read_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_taken <= '0;
    end else if (head_take && !pop_fire) begin
      head_taken <= head_taken + 1'b1;
    end else if (!head_take && pop_fire) begin
      head_taken <= head_taken - 1'b1;
    end
  end

  // Fill head registers from a push or a RAM word
  for (genvar slot = 0; slot < HEAD_DEPTH; slot++) begin : g_head
    logic push_here;
    logic read_here;
    logic pop_here;

    assign push_here = bypass && (head_take_index == HEAD_INDEX_W'(slot));
    assign read_here = read_valid_s2 && (read_slot_s2 == HEAD_INDEX_W'(slot));
    assign pop_here  = pop_fire && (head_read_index == HEAD_INDEX_W'(slot));

    always_ff @(posedge clk) begin
      if (push_here) begin
        head_entries[slot] <= push_data;
      end else if (read_here) begin
        head_entries[slot] <= ram_rdata;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_filled[slot] <= 1'b0;
      end else if (push_here || read_here) begin
        head_filled[slot] <= 1'b1;
      end else if (pop_here) begin
        head_filled[slot] <= 1'b0;
      end
    end
  end

  assign pop_valid = head_filled[head_read_index];
  assign pop_data  = head_entries[head_read_index];

endmodule
