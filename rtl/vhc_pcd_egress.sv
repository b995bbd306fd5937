// Photon-counting output FIFO and stream

module vhc_pcd_egress
  import vhc_pcd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                         matrix_egress_valid,
    input pcd_out_item_t                                matrix_egress_item,
    input logic          [PCD_SETS-1:0][PCD_WORD_W-1:0] table_egress_table_id,

    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [PCD_OUT_W-1:0] m_axis_tdata,
    output logic                 m_axis_tuser,
    output logic                 m_axis_tlast,

    output logic egress_stencil_credit,
    output logic egress_ctrl_empty,
    output logic egress_ctrl_event_view_out
);

  localparam int unsigned FIFO_COUNT_W = $clog2(PCD_OUT_FIFO_DEPTH) + 1;
  localparam int unsigned STATUS_PAD_W = PCD_WORD_W - PCD_STATUS_W;

  // Framing bits of a beat
  typedef struct packed {
    logic user;
    logic last;
  } beat_frame_t;

  localparam int unsigned FRAME_W = $bits(beat_frame_t);

  // Header beat
  typedef struct packed {
    logic [PCD_WORD_W-1:0] table_id;
    logic [PCD_GEOM_W-1:0] num_rows;
    logic [PCD_GEOM_W-1:0] row_len;
    logic [PCD_IN_W-1:0]   word;
  } header_beat_t;

  // Pixel beat
  typedef struct packed {
    logic [PCD_FLAGS_W-1:0] flags;
    logic [PCD_COUNT_W-1:0] raw_count;
    pcd_y_t                 y;
  } pixel_beat_t;

  // Trailer beat
  typedef struct packed {
    logic [PCD_WORD_W-1:0]   view;
    logic [PCD_WORD_W-1:0]   dropped;
    logic [PCD_WORD_W-1:0]   pixels;
    logic [STATUS_PAD_W-1:0] pad;
    logic [PCD_STATUS_W-1:0] status;
  } trailer_beat_t;

  if ($bits(
          header_beat_t
      ) != PCD_OUT_W || $bits(
          pixel_beat_t
      ) != PCD_OUT_W || $bits(
          trailer_beat_t
      ) != PCD_OUT_W) begin : g_beat_check
    $error("vhc_pcd_egress: every beat format must fill the output width");
  end

  // Beat formatting
  logic                                 item_header;
  logic                                 item_trailer;
  pcd_trailer_data_t                    trailer_data;
  logic              [  PCD_WORD_W-1:0] header_view;
  header_beat_t                         header_beat;
  pixel_beat_t                          pixel_beat;
  trailer_beat_t                        trailer_beat;
  logic              [   PCD_OUT_W-1:0] beat_data;
  beat_frame_t                          beat_frame;

  // Stage s1 and output FIFO
  logic                                 beat_valid_s1;
  logic              [   PCD_OUT_W-1:0] beat_data_s1;
  beat_frame_t                          beat_frame_s1;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker, which shows that the credits leave room for every push
  logic                                 data_push_ready;
  logic                                 frame_push_ready;
  logic                                 frame_pop_valid;
  logic              [FIFO_COUNT_W-1:0] frame_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 data_pop_valid;
  logic                                 data_pop_ready;
  logic              [   PCD_OUT_W-1:0] data_pop_data;
  logic              [FIFO_COUNT_W-1:0] data_count;
  logic                                 head_pop;
  beat_frame_t                          frame_pop_data;

  // Output register
  logic                                 load_output;
  logic                                 axis_handshake;

  assign item_header  = matrix_egress_item.view.kind == PCD_KIND_HEADER;
  assign item_trailer = matrix_egress_item.view.kind == PCD_KIND_TRAILER;
  assign trailer_data = pcd_trailer_data_t'(matrix_egress_item.data);

  // Latch the view number for the trailer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_view <= '0;
    end else if (matrix_egress_valid && item_header) begin
      header_view <= matrix_egress_item.data[PCD_WORD_W-1:0];
    end
  end

  // Format each kind of beat
  // TABLE_ID is read as the header leaves the matrix, while its set is still busy and cannot
  // be written.
  assign header_beat = '{
          table_id: table_egress_table_id[matrix_egress_item.view.set],
          num_rows: matrix_egress_item.view.num_rows,
          row_len: matrix_egress_item.view.row_len,
          word: matrix_egress_item.data
      };

  assign pixel_beat = '{
          flags: matrix_egress_item.flags,
          raw_count: matrix_egress_item.raw_count,
          y: matrix_egress_item.y
      };

  assign trailer_beat = '{
          view: header_view,
          dropped: trailer_data.dropped,
          pixels: trailer_data.pixels,
          pad: '0,
          status: matrix_egress_item.view.status
      };

  always_comb begin
    if (item_header) begin
      beat_data = header_beat;
    end else if (item_trailer) begin
      beat_data = trailer_beat;
    end else begin
      beat_data = pixel_beat;
    end
  end

  assign beat_frame = '{user: item_header, last: item_trailer};

  // Register stage s1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= matrix_egress_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_frame_s1 <= '0;
    end else if (matrix_egress_valid) begin
      beat_frame_s1 <= beat_frame;
    end
  end

  always_ff @(posedge clk) begin
    if (matrix_egress_valid) begin
      beat_data_s1 <= beat_data;
    end
  end

  // Queue beat data in the RAM
  // The 128-bit beat fills two 64-bit macro lanes exactly, so its framing bits go to a queue
  // of flops that is pushed and popped with it.
  vhc_fifo #(
      .DEPTH  (PCD_OUT_FIFO_DEPTH),
      .WIDTH  (PCD_OUT_W),
      .USE_RAM(1'b1)
  ) u_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_valid_s1),
      .push_ready(data_push_ready),
      .push_data (beat_data_s1),
      .pop_valid (data_pop_valid),
      .pop_ready (data_pop_ready),
      .pop_data  (data_pop_data),
      .count     (data_count)
  );

  // Queue framing bits in flops
  // This queue shows its head as soon as it is pushed, which is never later than the RAM
  // queue, so popping both on the RAM queue's pop keeps them in step.
  vhc_fifo #(
      .DEPTH  (PCD_OUT_FIFO_DEPTH),
      .WIDTH  (FRAME_W),
      .USE_RAM(1'b0)
  ) u_frame_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_valid_s1),
      .push_ready(frame_push_ready),
      .push_data (beat_frame_s1),
      .pop_valid (frame_pop_valid),
      .pop_ready (head_pop),
      .pop_data  (frame_pop_data),
      .count     (frame_count)
  );

  // Load the output register when it empties or drains
  assign load_output = !m_axis_tvalid || m_axis_tready;
  assign data_pop_ready = load_output;
  assign head_pop = load_output && data_pop_valid;
  assign axis_handshake = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
    end else if (load_output) begin
      m_axis_tvalid <= data_pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      m_axis_tdata <= data_pop_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tuser <= 1'b0;
      m_axis_tlast <= 1'b0;
    end else if (head_pop) begin
      m_axis_tuser <= frame_pop_data.user;
      m_axis_tlast <= frame_pop_data.last;
    end
  end

  // Return one credit per beat sent, and count views out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_stencil_credit <= 1'b0;
      egress_ctrl_event_view_out <= 1'b0;
    end else begin
      egress_stencil_credit <= axis_handshake;
      egress_ctrl_event_view_out <= axis_handshake && m_axis_tlast;
    end
  end

  // Report state
  assign egress_ctrl_empty = !beat_valid_s1 && data_count == '0 && !m_axis_tvalid
      && !egress_stencil_credit && !egress_ctrl_event_view_out;

endmodule
