// Photon-counting stencil credit proof

module pcd_stencil_credit_fv
  import vhc_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free items, sent under ingest's credit A rule and pushed after any delay
    input logic         send,
    input logic         push,
    input pcd_cp_item_t item,

    // Free credit returns from egress, one per item issued earlier
    input logic egress_credit
);

  localparam int unsigned MAX_ROW_LEN = 8;
  localparam int unsigned CREDIT_A_W = $clog2(PCD_STENCIL_FIFO_DEPTH + 1);
  localparam int unsigned CREDIT_B_W = $clog2(PCD_OUT_FIFO_DEPTH + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(PCD_STENCIL_FIFO_DEPTH) + 1;
  localparam int unsigned INDEX_W = $clog2(PCD_STENCIL_FIFO_DEPTH);
  localparam int unsigned SUM_W = CREDIT_B_W + 2;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam logic [CREDIT_A_W-1:0] CREDITS_A_FULL = CREDIT_A_W'(PCD_STENCIL_FIFO_DEPTH);
  localparam logic [CREDIT_B_W-1:0] CREDITS_B_FULL = CREDIT_B_W'(PCD_OUT_FIFO_DEPTH);

  logic                               ingest_credit;
  logic                               out_valid;
  pcd_stencil_item_t                  out_item;

  logic                               reset_done = 1'b0;
  logic                               out_of_reset;
  logic              [CREDIT_A_W-1:0] credit_a;
  logic              [CREDIT_A_W-1:0] pending;
  logic              [CREDIT_B_W-1:0] outstanding;
  logic                               popped;

  vhc_pcd_stencil #(
      .MAX_ROW_LEN(MAX_ROW_LEN)
  ) u_stencil (
      .clk                  (clk),
      .rst_n                (rst_n),
      .repair_stencil_valid (push),
      .repair_stencil_item  (item),
      .stencil_ingest_credit(ingest_credit),
      .stencil_matrix_valid (out_valid),
      .stencil_matrix_item  (out_item),
      .egress_stencil_credit(egress_credit)
  );

  // Start in reset, then reset at any time
  always_ff @(posedge clk) begin
    reset_done   <= 1'b1;
    out_of_reset <= rst_n;
  end

  always_comb begin
    assume (reset_done || !rst_n);
    assume (!push || (item.view.kind inside {PCD_KIND_HEADER, PCD_KIND_PIXEL, PCD_KIND_TRAILER}));
  end

  // Count credit A as ingest does: an item is sent only with credit
  // Pile-up and repair are a pool that passes the sent items on after any delay.
  always_comb begin
    assume (!send || (credit_a != '0));
    assume (!push || (pending != '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_a <= CREDITS_A_FULL;
      pending  <= '0;
      popped   <= 1'b0;
    end else begin
      credit_a <= credit_a - CREDIT_A_W'(send) + CREDIT_A_W'(ingest_credit);
      pending  <= pending + CREDIT_A_W'(send) - CREDIT_A_W'(push);
      popped   <= u_stencil.head_pop;
    end
  end

  // Let egress return one credit for each item issued earlier
  always_comb begin
    assume (!egress_credit || (outstanding != '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CREDIT_B_W'(u_stencil.issue) - CREDIT_B_W'(egress_credit);
    end
  end

  // Credit A is conserved and the input FIFO never overflows
  always_comb begin
    if (rst_n) begin
      assert (SUM_W'(credit_a) + SUM_W'(pending) + SUM_W'(u_stencil.fifo_count)
          + SUM_W'(ingest_credit) == SUM_W'(PCD_STENCIL_FIFO_DEPTH));
      assert (u_stencil.fifo_count <= FIFO_COUNT_W'(PCD_STENCIL_FIFO_DEPTH));
      assert (!push || u_stencil.fifo_push_ready);
      assert (ingest_credit == popped);
    end
  end

  // Credit B is conserved and nothing issues without it
  always_comb begin
    if (rst_n) begin
      assert (u_stencil.credit_count <= CREDITS_B_FULL);
      assert (SUM_W'(u_stencil.credit_count) + SUM_W'(outstanding) == SUM_W'(PCD_OUT_FIFO_DEPTH));
      assert (!u_stencil.issue || (u_stencil.credit_count != '0));
    end
  end

  // Internal invariants of the input FIFO that close the induction
  logic [SUM_W-1:0] ram_count;
  logic [SUM_W-1:0] prefetch_count;
  logic [SUM_W-1:0] read_in_flight;

  assign ram_count = SUM_W'(u_stencil.u_input_fifo.g_ram.ram_count);
  assign prefetch_count = SUM_W'(u_stencil.u_input_fifo.g_ram.prefetch_count);
  assign read_in_flight = SUM_W'(u_stencil.u_input_fifo.g_ram.read_valid_s1)
      + SUM_W'(u_stencil.u_input_fifo.g_ram.read_valid_s2);

  always_comb begin
    if (rst_n) begin
      assert (SUM_W'(u_stencil.fifo_count) == ram_count + prefetch_count + read_in_flight);
      assert (prefetch_count + read_in_flight <= SUM_W'(PREFETCH_DEPTH));
      assert (INDEX_W'(u_stencil.u_input_fifo.g_ram.ram_write_index
          - u_stencil.u_input_fifo.g_ram.ram_read_index) == INDEX_W'(ram_count));
      assert (!out_of_reset || (u_stencil.fifo_push_ready
          == (u_stencil.fifo_count != FIFO_COUNT_W'(PCD_STENCIL_FIFO_DEPTH))));
    end
  end

endmodule
