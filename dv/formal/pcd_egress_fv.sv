// Photon-counting output FIFO credit and order proof

module pcd_egress_fv
  import vhc_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free stencil issue and free arrival of issued items from the matrix
    input logic                                         issue,
    input logic                                         arrive,
    input pcd_out_item_t                                item,
    input logic          [PCD_SETS-1:0][PCD_WORD_W-1:0] table_id,

    // Free output handshake and choice of the watched beat
    input logic m_axis_tready,
    input logic watch_pick
);

  localparam int unsigned CREDIT_W = $clog2(PCD_OUT_FIFO_DEPTH + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(PCD_OUT_FIFO_DEPTH) + 1;
  localparam int unsigned INDEX_W = $clog2(PCD_OUT_FIFO_DEPTH);
  localparam int unsigned SUM_W = CREDIT_W + 2;
  localparam int unsigned PREFETCH_COUNT_W = 3;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam logic [CREDIT_W-1:0] CREDITS_FULL = CREDIT_W'(PCD_OUT_FIFO_DEPTH);

  // Output beat as the output stream's field table forms it
  typedef struct packed {
    logic                 user;
    logic                 last;
    logic [PCD_OUT_W-1:0] data;
  } beat_t;

  logic                   m_axis_tvalid;
  logic  [ PCD_OUT_W-1:0] m_axis_tdata;
  logic                   m_axis_tuser;
  logic                   m_axis_tlast;
  logic                   credit_return;

  logic                   reset_done = 1'b0;
  logic                   out_of_reset;
  logic                   handshake;
  logic  [  CREDIT_W-1:0] credit_count;
  logic  [  CREDIT_W-1:0] pending;
  logic  [  CREDIT_W-1:0] held;
  logic  [PCD_WORD_W-1:0] last_view;
  beat_t                  expected;

  vhc_pcd_egress u_egress (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .matrix_egress_valid       (arrive),
      .matrix_egress_item        (item),
      .table_egress_table_id     (table_id),
      .m_axis_tvalid             (m_axis_tvalid),
      .m_axis_tready             (m_axis_tready),
      .m_axis_tdata              (m_axis_tdata),
      .m_axis_tuser              (m_axis_tuser),
      .m_axis_tlast              (m_axis_tlast),
      .egress_stencil_credit     (credit_return),
      .egress_ctrl_empty         (),
      .egress_ctrl_event_view_out()
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done   <= 1'b1;
    out_of_reset <= rst_n;
  end

  always_comb begin
    assume (reset_done || !rst_n);
    assume (!arrive || (item.view.kind inside {PCD_KIND_HEADER, PCD_KIND_PIXEL, PCD_KIND_TRAILER}));
  end

  assign handshake = m_axis_tvalid && m_axis_tready;

  // Count credit B as the stencil does: an item issues only with credit
  always_comb begin
    assume (!issue || (credit_count != '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_count <= CREDITS_FULL;
    end else if (issue && !credit_return) begin
      credit_count <= credit_count - 1'b1;
    end else if (!issue && credit_return) begin
      credit_count <= credit_count + 1'b1;
    end
  end

  // Items issued reach the output FIFO in order, after any delay, at most one a cycle
  always_comb begin
    assume (!arrive || (pending != '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      held    <= '0;
    end else begin
      pending <= pending + CREDIT_W'(issue) - CREDIT_W'(arrive);
      held    <= held + CREDIT_W'(arrive) - CREDIT_W'(handshake);
    end
  end

  // Form the expected beat of an arriving item
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_view <= '0;
    end else if (arrive && (item.view.kind == PCD_KIND_HEADER)) begin
      last_view <= item.data[PCD_WORD_W-1:0];
    end
  end

  always_comb begin
    expected = '0;
    expected.user = item.view.kind == PCD_KIND_HEADER;
    expected.last = item.view.kind == PCD_KIND_TRAILER;
    if (item.view.kind == PCD_KIND_HEADER) begin
      expected.data[63:0]   = item.data;
      expected.data[79:64]  = item.view.row_len;
      expected.data[95:80]  = item.view.num_rows;
      expected.data[127:96] = table_id[item.view.set];
    end else if (item.view.kind == PCD_KIND_TRAILER) begin
      expected.data[7:0]    = item.view.status;
      expected.data[63:32]  = item.data[31:0];
      expected.data[95:64]  = item.data[63:32];
      expected.data[127:96] = last_view;
    end else begin
      for (int b = 0; b < PCD_THRESHOLDS; b++) begin
        expected.data[24*b+:24] = item.y[b];
      end
      expected.data[111:96]  = item.raw_count;
      expected.data[127:112] = item.flags;
    end
  end

  // Credits are conserved, and the output FIFO never overflows
  always_comb begin
    if (rst_n) begin
      assert (credit_count <= CREDITS_FULL);
      assert (SUM_W'(credit_count) + SUM_W'(pending) + SUM_W'(held) + SUM_W'(credit_return)
          == SUM_W'(PCD_OUT_FIFO_DEPTH));
      assert (SUM_W'(held) == SUM_W'(u_egress.beat_valid_s1) + SUM_W'(u_egress.data_count)
          + SUM_W'(m_axis_tvalid));
      assert (u_egress.data_count <= FIFO_COUNT_W'(PCD_OUT_FIFO_DEPTH));
      assert (u_egress.frame_count == u_egress.data_count);
      assert (!u_egress.beat_valid_s1 || u_egress.data_push_ready);
      assert (!u_egress.beat_valid_s1 || u_egress.frame_push_ready);
      assert (!credit_return || (credit_count != CREDITS_FULL) || issue);
    end
  end

  // Watch one beat from its arrival to the output
  logic                 watching;
  logic                 watched_left;
  beat_t                watched;
  logic  [CREDIT_W-1:0] watched_ahead;
  logic                 watch_start;
  logic                 watched_out;

  assign watch_start = !watching && !watched_left && watch_pick && arrive;
  assign watched_out = watching && handshake && (watched_ahead == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching      <= 1'b0;
      watched_left  <= 1'b0;
      watched_ahead <= '0;
    end else if (watch_start) begin
      watching      <= 1'b1;
      watched       <= expected;
      watched_ahead <= held - CREDIT_W'(handshake);
    end else if (watching && handshake) begin
      if (watched_ahead == '0) begin
        watching     <= 1'b0;
        watched_left <= 1'b1;
      end else begin
        watched_ahead <= watched_ahead - 1'b1;
      end
    end
  end

  // Watched beat leaves intact, after every beat ahead of it
  always_comb begin
    if (rst_n && watched_out) begin
      assert (m_axis_tdata == watched.data);
      assert (m_axis_tuser == watched.user);
      assert (m_axis_tlast == watched.last);
    end
    if (rst_n && watching) begin
      assert (watched_ahead < held);
    end
  end

  // Locate the watched beat: output register, prefetch buffer, RAM read stages, RAM, stage s1
  // These invariants close the induction, with the framing queue of flops beside the RAM queue.
  logic [CREDIT_W-1:0] ahead_prefetch;
  logic [CREDIT_W-1:0] ahead_read_s2;
  logic [CREDIT_W-1:0] ahead_read_s1;
  logic [CREDIT_W-1:0] ahead_ram;
  logic [CREDIT_W-1:0] ahead_stage;
  logic [ INDEX_W-1:0] ram_slot;
  logic [ INDEX_W-1:0] frame_slot;
  logic [         1:0] prefetch_slot;
  logic [CREDIT_W-1:0] read_in_flight;
  logic [CREDIT_W-1:0] prefetch_count;
  logic [CREDIT_W-1:0] ram_count;

  assign read_in_flight = CREDIT_W'(u_egress.u_data_fifo.g_ram.read_valid_s1)
      + CREDIT_W'(u_egress.u_data_fifo.g_ram.read_valid_s2);
  assign prefetch_count = CREDIT_W'(u_egress.u_data_fifo.g_ram.prefetch_count);
  assign ram_count = CREDIT_W'(u_egress.u_data_fifo.g_ram.ram_count);
  assign ahead_prefetch = CREDIT_W'(m_axis_tvalid);
  assign ahead_read_s2 = ahead_prefetch + prefetch_count;
  assign ahead_read_s1 = ahead_read_s2 + CREDIT_W'(u_egress.u_data_fifo.g_ram.read_valid_s2);
  assign ahead_ram = ahead_read_s1 + CREDIT_W'(u_egress.u_data_fifo.g_ram.read_valid_s1);
  assign ahead_stage = ahead_ram + ram_count;
  assign prefetch_slot = u_egress.u_data_fifo.g_ram.prefetch_read_index
      + 2'(watched_ahead - ahead_prefetch);
  assign ram_slot = u_egress.u_data_fifo.g_ram.ram_read_index + INDEX_W'(watched_ahead - ahead_ram);
  assign frame_slot = u_egress.u_frame_fifo.g_flops.read_index
      + INDEX_W'(watched_ahead - ahead_prefetch);

  always_comb begin
    if (rst_n) begin
      assert (u_egress.header_view == last_view);
      assert (SUM_W'(u_egress.data_count) == SUM_W'(ram_count) + SUM_W'(prefetch_count)
          + SUM_W'(read_in_flight));
      assert (prefetch_count + read_in_flight <= CREDIT_W'(PREFETCH_DEPTH));
      assert (INDEX_W'(u_egress.u_data_fifo.g_ram.ram_write_index
          - u_egress.u_data_fifo.g_ram.ram_read_index) == INDEX_W'(ram_count));
      assert (2'(u_egress.u_data_fifo.g_ram.prefetch_write_index
          - u_egress.u_data_fifo.g_ram.prefetch_read_index) == 2'(prefetch_count));
      assert (u_egress.u_data_fifo.g_ram.u_storage.read_valid_s1
          == u_egress.u_data_fifo.g_ram.read_valid_s1);
      assert (!u_egress.u_data_fifo.g_ram.read_valid_s1 || !u_egress.u_data_fifo.g_ram.read_valid_s2
          || (prefetch_count != CREDIT_W'(PREFETCH_DEPTH)));
      assert (INDEX_W'(u_egress.u_frame_fifo.g_flops.write_index
          - u_egress.u_frame_fifo.g_flops.read_index) == INDEX_W'(u_egress.frame_count));
      assert (!out_of_reset || (u_egress.data_push_ready
          == (u_egress.data_count != FIFO_COUNT_W'(PCD_OUT_FIFO_DEPTH))));
      assert (!out_of_reset || (u_egress.frame_push_ready
          == (u_egress.frame_count != FIFO_COUNT_W'(PCD_OUT_FIFO_DEPTH))));
      assert (out_of_reset || !u_egress.beat_valid_s1);
    end

    if (rst_n && watching) begin
      if (watched_ahead < ahead_prefetch) begin
        assert (m_axis_tdata == watched.data);
        assert (m_axis_tuser == watched.user);
        assert (m_axis_tlast == watched.last);
      end else if (watched_ahead < ahead_stage) begin
        assert (u_egress.u_frame_fifo.g_flops.entries[frame_slot] == {watched.user, watched.last});
        if (watched_ahead < ahead_read_s2) begin
          assert (u_egress.u_data_fifo.g_ram.prefetch_entries[prefetch_slot] == watched.data);
        end else if (watched_ahead < ahead_read_s1) begin
          assert (u_egress.u_data_fifo.g_ram.u_storage.rdata == watched.data);
        end else if (watched_ahead < ahead_ram) begin
          assert (u_egress.u_data_fifo.g_ram.u_storage.g_flops.read_data_s1 == watched.data);
        end else begin
          assert (u_egress.u_data_fifo.g_ram.u_storage.g_flops.memory[ram_slot] == watched.data);
        end
      end else begin
        assert (u_egress.beat_valid_s1);
        assert (u_egress.beat_data_s1 == watched.data);
        assert (u_egress.beat_frame_s1 == {watched.user, watched.last});
      end
    end
  end

endmodule
