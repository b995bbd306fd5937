// Table port AXI4 checker

module vhc_table_axi_chk
  import vhc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic     [  AXI_ID_W-1:0] s_axi_awid,
    input logic     [           7:0] s_axi_awlen,
    input logic                      s_axi_awvalid,
    input logic                      s_axi_awready,
    input logic                      s_axi_wvalid,
    input logic                      s_axi_wready,
    input logic     [  AXI_ID_W-1:0] s_axi_bid,
    input logic     [           1:0] s_axi_bresp,
    input logic                      s_axi_bvalid,
    input logic                      s_axi_bready,
    input logic     [  AXI_ID_W-1:0] s_axi_arid,
    input logic     [           7:0] s_axi_arlen,
    input logic                      s_axi_arvalid,
    input logic                      s_axi_arready,
    input logic     [  AXI_ID_W-1:0] s_axi_rid,
    input logic     [AXI_DATA_W-1:0] s_axi_rdata,
    input logic     [           1:0] s_axi_rresp,
    input logic                      s_axi_rlast,
    input logic                      s_axi_rvalid,
    input logic                      s_axi_rready,
    input tbl_vec_t                  axi_bank_valid,
    input logic                      axi_bank_write,
    input logic                      read_issue,
    input logic                      target_active,

    // Stream handshakes at the block's ports, for the assumptions of the read wait bound
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic m_axis_tready
);

  // The slave holds at most one burst in service and one waiting per channel
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned BEATS_W = 9;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [7:0]          len;
  } burst_t;

  logic                 reset_armed;

  logic                 reset_seen;
  logic   [        1:0] reset_edges;
  logic                 checks_off;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;
  logic                 ar_fire;
  logic                 r_fire;
  burst_t               write_queue           [QUEUE_DEPTH];
  burst_t               read_queue            [QUEUE_DEPTH];
  logic   [        1:0] write_count;
  logic   [        1:0] read_count;
  logic   [BEATS_W-1:0] write_beats;
  logic   [BEATS_W-1:0] read_beats;
  burst_t               write_head;
  burst_t               read_head;

  // Bursts of the other channel accepted ahead of each queued burst, a write ahead on a tie
  logic   [        1:0] read_writes_ahead     [QUEUE_DEPTH];
  logic   [        1:0] write_reads_ahead     [QUEUE_DEPTH];
  logic   [        1:0] read_writes_ahead_next[QUEUE_DEPTH];
  logic   [        1:0] write_reads_ahead_next[QUEUE_DEPTH];
  logic   [        1:0] writes_open_next;
  logic   [        1:0] reads_open_next;

  // Link burst limit, at most 185 + 0.82 W beats in any W cycles, scaled by 50 to integers
  localparam int unsigned LINK_SCALE = 50;
  localparam int unsigned LINK_RATE = 41;
  localparam int unsigned LINK_BURST = 9250;
  localparam int unsigned LINK_W = 15;

  // Longest wait from the AR handshake to rvalid of a first beat of an active bank
  localparam int unsigned WAIT_READY_MAX = 1047;
  localparam int unsigned WAIT_STALL_MAX = 2498;
  localparam int unsigned WAIT_W = 16;

  logic [LINK_W-1:0] link_excess;
  logic [  LINK_W:0] link_excess_next;
  logic              link_over;
  logic              output_stalled;
  logic              wait_start;
  logic              wait_open;
  logic              wait_issued;
  logic              wait_shadow;
  logic              wait_counts;
  logic [WAIT_W-1:0] wait_cycles;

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

  // Check the outputs from the second clock edge in reset, because a flop whose reset starts
  // low without an edge takes it only at a clock edge
  initial reset_edges = '0;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 2'b00 : {reset_edges[0], 1'b1};
  end

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign b_fire = s_axi_bvalid && s_axi_bready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire = s_axi_rvalid && s_axi_rready;
  assign write_head = write_queue[0];
  assign read_head = read_queue[0];

  // Keep the accepted bursts in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count <= '0;
      write_beats <= '0;
    end else begin
      if (b_fire) begin
        write_queue[0] <= write_queue[1];
        write_beats <= '0;
      end else if (w_fire) begin
        write_beats <= write_beats + 1'b1;
      end
      if (aw_fire) begin
        write_queue[32'(write_count)-32'(b_fire)] <= '{id: s_axi_awid, len: s_axi_awlen};
      end
      write_count <= write_count + 2'(aw_fire) - 2'(b_fire);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count <= '0;
      read_beats <= '0;
    end else begin
      if (r_fire && s_axi_rlast) begin
        read_queue[0] <= read_queue[1];
        read_beats <= '0;
      end else if (r_fire) begin
        read_beats <= read_beats + 1'b1;
      end
      if (ar_fire) begin
        read_queue[32'(read_count)-32'(r_fire&&s_axi_rlast)] <= '{
            id: s_axi_arid,
            len: s_axi_arlen
        };
      end
      read_count <= read_count + 2'(ar_fire) - 2'(r_fire && s_axi_rlast);
    end
  end

  // Count the older bursts of the other channel for every queued burst
  // Responses of one channel come in order, so a response always ends the oldest burst that
  // a younger burst of the other channel counts.
  assign writes_open_next = write_count + 2'(aw_fire) - 2'(b_fire);
  assign reads_open_next  = read_count - 2'(r_fire && s_axi_rlast);

  always_comb begin
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      // Move up behind a finished burst
      if (r_fire && s_axi_rlast) begin
        read_writes_ahead_next[slot] = (slot + 1 < QUEUE_DEPTH) ? read_writes_ahead[slot+1] : '0;
      end else begin
        read_writes_ahead_next[slot] = read_writes_ahead[slot];
      end
      if (b_fire) begin
        write_reads_ahead_next[slot] = (slot + 1 < QUEUE_DEPTH) ? write_reads_ahead[slot+1] : '0;
      end else begin
        write_reads_ahead_next[slot] = write_reads_ahead[slot];
      end

      // Drop the burst that has just ended on the other channel
      if (b_fire && (read_writes_ahead_next[slot] != '0)) begin
        read_writes_ahead_next[slot] = read_writes_ahead_next[slot] - 1'b1;
      end
      if (r_fire && s_axi_rlast && (write_reads_ahead_next[slot] != '0)) begin
        write_reads_ahead_next[slot] = write_reads_ahead_next[slot] - 1'b1;
      end

      // Start a burst accepted now
      if (ar_fire && (slot == 32'(reads_open_next))) begin
        read_writes_ahead_next[slot] = writes_open_next;
      end
      if (aw_fire && (slot == 32'(write_count) - 32'(b_fire))) begin
        write_reads_ahead_next[slot] = reads_open_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_writes_ahead <= '{default: '0};
      write_reads_ahead <= '{default: '0};
    end else begin
      read_writes_ahead <= read_writes_ahead_next;
      write_reads_ahead <= write_reads_ahead_next;
    end
  end

  // Track the link limit as the largest excess of beats over 0.82 per cycle in a window ending now
  // The excess is kept in fiftieths, so a beat adds 50 and every cycle takes 41.
  assign link_excess_next = (LINK_W + 1)'(link_excess) +
      (LINK_W + 1)'((s_axis_tvalid && s_axis_tready) ? LINK_SCALE : 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_excess <= '0;
      link_over   <= 1'b0;
    end else if (!link_over) begin
      link_excess <= (link_excess_next > (LINK_W + 1)'(LINK_RATE)) ?
          LINK_W'(link_excess_next - (LINK_W + 1)'(LINK_RATE)) : '0;
      link_over <= link_excess_next > (LINK_W + 1)'(LINK_BURST + LINK_RATE);
    end
  end

  // Note any output beat that has waited for ready since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_stalled <= 1'b0;
    end else if (m_axis_tvalid && !m_axis_tready) begin
      output_stalled <= 1'b1;
    end
  end

  // Time a read accepted while no other burst is in service or waiting
  assign wait_start = ar_fire && !aw_fire && (read_count == '0) && (write_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_open   <= 1'b0;
      wait_issued <= 1'b0;
      wait_shadow <= 1'b0;
      wait_cycles <= '0;
    end else if (wait_start) begin
      wait_open   <= 1'b1;
      wait_issued <= 1'b0;
      wait_shadow <= 1'b0;
      wait_cycles <= WAIT_W'(1);
    end else if (wait_open) begin
      wait_open <= !s_axi_rvalid;
      if (wait_cycles != '1) begin
        wait_cycles <= wait_cycles + 1'b1;
      end
      if (read_issue && !wait_issued) begin
        wait_issued <= 1'b1;
        wait_shadow <= (axi_bank_valid != '0) && !target_active;
      end
    end
  end

  // Leave out a first beat of a shadow bank, which waits for the owner's writes instead
  assign wait_counts = wait_open &&
      !(wait_issued ? wait_shadow : ((axi_bank_valid != '0) && !target_active));

  // Nothing accepted or offered in reset
  quiet_in_reset :
  assert property (@(posedge clk) reset_edges[1] && !rst_n |->
      !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid);

  // Handshake outputs known
  outputs_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid}
  ));

  inputs_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {s_axi_awvalid, s_axi_wvalid, s_axi_arvalid, s_axi_bready, s_axi_rready}
  ));

  // Responses held until taken
  b_held :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));

  r_held :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ));

  // Queues never overflow
  write_queue_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      write_count <= 2'(QUEUE_DEPTH) && !(aw_fire && (write_count == 2'(QUEUE_DEPTH))));

  read_queue_bounded :
  assert property (@(posedge clk) disable iff (checks_off)
      read_count <= 2'(QUEUE_DEPTH) && !(ar_fire && (read_count == 2'(QUEUE_DEPTH))));

  // Exactly len + 1 read beats, rlast on the last
  read_beat_has_burst :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axi_rvalid |-> (read_count != '0) && (s_axi_rid == read_head.id));

  rlast_on_last_beat :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axi_rvalid |-> s_axi_rlast == (read_beats == BEATS_W'(read_head.len)));

  // Write data only for an accepted burst, and never more than len + 1 beats
  write_beat_has_burst :
  assert property (@(posedge clk) disable iff (checks_off)
      w_fire |-> (write_count != '0) && (write_beats <= BEATS_W'(write_head.len)));

  // One response per burst, after all of its data
  bresp_after_data :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axi_bvalid |-> (write_count != '0) && (write_beats == BEATS_W'(write_head.len) + 1'b1) &&
      (s_axi_bid == write_head.id));

  bresp_code :
  assert property (@(posedge clk) disable iff (checks_off) s_axi_bvalid |-> s_axi_bresp != 2'b01);

  rresp_code :
  assert property (@(posedge clk) disable iff (checks_off) s_axi_rvalid |-> s_axi_rresp != 2'b01);

  // Serve bursts in the order of their address handshakes, a write first on a tie
  read_after_older_writes :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axi_rvalid |-> read_writes_ahead[0] == '0);

  write_after_older_reads :
  assert property (@(posedge clk) disable iff (checks_off)
      s_axi_bvalid |-> write_reads_ahead[0] == '0);

  // One burst at a time
  one_burst_at_a_time :
  assert property (@(posedge clk) disable iff (checks_off)
      !(s_axi_rvalid && (s_axi_wready || s_axi_bvalid)));

  // One memory access per cycle
  one_access :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(axi_bank_valid));

  // An active bank read waits for the datapath and at most one engine read, so its wait follows
  // from the link limit, and with an output that never stalled from the input alone
  read_wait_output_ready :
  assert property (@(posedge clk) disable iff (checks_off)
      wait_counts && !link_over && !output_stalled |-> wait_cycles <= WAIT_W'(WAIT_READY_MAX));

  read_wait_any_output :
  assert property (@(posedge clk) disable iff (checks_off)
      wait_counts && !link_over |-> wait_cycles <= WAIT_W'(WAIT_STALL_MAX));

  write_access_known :
  assert property (@(posedge clk) disable iff (checks_off) |axi_bank_valid |-> !$isunknown(
      axi_bank_write
  ));

endmodule
