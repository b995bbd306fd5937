// Table port AXI4 slave

module vhc_table_axi
  import vhc_pkg::*;
#(
    parameter int unsigned NUM_SETS = 1,
    parameter int unsigned NUM_CONV = 512
) (
    input logic clk,
    input logic rst_n,

    // Gain clamp
    input logic [GAIN_W-1:0] ctrl_axi_gain_min,
    input logic [GAIN_W-1:0] ctrl_axi_gain_max,

    // AXI4 slave
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [           7:0] s_axi_wstrb,
    // The beat count ends a write burst, so wlast is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  logic                  s_axi_wlast,
    // verilator lint_on UNUSEDSIGNAL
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

    // Table state
    input tbl_vec_t table_axi_active,
    input tbl_vec_t table_axi_pending,
    input tbl_vec_t table_axi_owned,

    // Table memory access
    output tbl_vec_t                               axi_bank_valid,
    output logic                                   axi_bank_write,
    output logic                                   axi_bank_select,
    output logic        [    CHAN_W-1:0]           axi_bank_addr,
    output logic        [      GAIN_W:0]           axi_bank_chan_wdata,
    output slice_word_t [  NUM_SETS-1:0]           axi_bank_slice_wdata,
    input  tbl_vec_t                               bank_axi_ready,
    input  logic        [2*NUM_SETS-1:0][GAIN_W:0] bank_axi_chan_rdata,
    input  slice_word_t [  NUM_SETS-1:0]           bank_axi_slice_rdata,

    // Complete bits cleared by writes, by physical bank
    output logic [1:0][TBL_BITS-1:0] axi_table_clear,
    output logic                     axi_table_clear_set,

    // Events and converter enable mask
    output logic                axi_table_error,
    output logic                axi_table_gain_bad,
    output logic [NUM_CONV-1:0] axi_table_mask
);

  localparam int unsigned NUM_CHAN = NUM_CONV * CHAN_PER_CONV;
  localparam int unsigned SLICE_ENTRIES = NUM_CONV * SLICES;
  localparam int unsigned MASK_WORDS = (NUM_CONV + AXI_DATA_W - 1) / AXI_DATA_W;
  localparam int unsigned INDEX_W = 15;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned STRB_W = AXI_DATA_W / 8;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned WRITE_FIFO_DEPTH = 2;
  localparam int unsigned WRITE_FIFO_W = STRB_W + AXI_DATA_W;
  localparam int unsigned READ_FIFO_DEPTH = 4;
  localparam int unsigned READ_FIFO_W = 1 + 2 + AXI_DATA_W;
  localparam int unsigned READ_COUNT_W = $clog2(READ_FIFO_DEPTH) + 1;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_8_BYTES = 3'd3;

  // Entry fields of the 64-bit word
  localparam int unsigned FLAT_BAD_BIT = 31;
  localparam int unsigned SLICE_GAIN_LSB = 32;

  typedef enum logic [1:0] {
    REGION_DARK  = 2'd0,
    REGION_FLAT  = 2'd1,
    REGION_SLICE = 2'd2,
    REGION_MASK  = 2'd3
  } region_e;

  typedef struct packed {
    logic               undefined;
    region_e            region;
    logic               set;
    logic               bank;
    tbl_vec_t           table_select;
    logic [INDEX_W-1:0] index;
    logic [SLICE_W-1:0] entry;
    logic [CHAN_W-1:0]  ram_addr;
  } beat_decode_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [LEN_W-1:0]      len;
    logic                  burst_ok;
  } addr_entry_t;

  typedef enum logic [2:0] {
    BURST_IDLE       = 3'd0,
    BURST_WRITE      = 3'd1,
    BURST_RMW_WAIT   = 3'd2,
    BURST_RMW_MERGE  = 3'd3,
    BURST_RMW_WRITE  = 3'd4,
    BURST_WRITE_RESP = 3'd5,
    BURST_READ       = 3'd6,
    BURST_READ_DRAIN = 3'd7
  } burst_state_e;

  typedef enum logic [1:0] {
    SOURCE_ZERO = 2'd0,
    SOURCE_MASK = 2'd1,
    SOURCE_RAM  = 2'd2
  } read_source_e;

  typedef struct packed {
    logic               last;
    logic [1:0]         resp;
    read_source_e       source;
    region_e            region;
    logic               set;
    logic [SLICE_W-1:0] entry;
    logic [INDEX_W-1:0] index;
  } read_meta_t;

  // Decode one beat address
  function automatic beat_decode_t decode_beat(input logic [AXI_ADDR_W-1:0] address);
    beat_decode_t decode;
    logic [2:0] region_field;
    logic [INDEX_W:0] limit;

    region_field = address[22:20];
    decode.region = region_e'(region_field[1:0]);
    decode.set = address[19];
    decode.bank = address[18];
    decode.index = address[17:3];
    decode.entry = address[5:3];

    case (decode.region)
      REGION_DARK, REGION_FLAT: begin
        limit = (INDEX_W + 1)'(NUM_CHAN);
        decode.ram_addr = decode.index;
      end
      REGION_SLICE: begin
        limit = (INDEX_W + 1)'(SLICE_ENTRIES);
        decode.ram_addr = decode.index >> SLICE_W;
      end
      default: begin
        limit = (INDEX_W + 1)'(MASK_WORDS);
        decode.ram_addr = decode.index;
      end
    endcase

    decode.undefined = address[23] || (address[2:0] != 3'd0) || region_field[2] ||
        (decode.set && (NUM_SETS < 2)) || ({1'b0, decode.index} >= limit) ||
        ((decode.region == REGION_MASK) && (address[19:18] != 2'd0));

    decode.table_select = '0;
    if (!decode.undefined) begin
      case (decode.region)
        REGION_DARK:  decode.table_select[{1'b0, decode.set, 1'b0}] = 1'b1;
        REGION_FLAT:  decode.table_select[{1'b0, decode.set, 1'b1}] = 1'b1;
        REGION_SLICE: decode.table_select[TBL_BIT_SLICE] = 1'b1;
        default:      decode.table_select = '0;
      endcase
    end
    return decode;
  endfunction

  addr_entry_t                                     write_addr_q;
  addr_entry_t                                     read_addr_q;
  logic                                            write_addr_full;
  logic                                            read_addr_full;
  logic                                            write_addr_full_next;
  logic                                            read_addr_full_next;
  logic                                            write_addr_take;
  logic                                            read_addr_take;
  logic                                            read_older;
  logic                                            write_start;
  logic                                            read_start;

  burst_state_e                                    burst_state;
  logic         [    AXI_ID_W-1:0]                 burst_id;
  logic                                            burst_ok;
  logic         [  AXI_ADDR_W-1:0]                 beat_addr;
  logic         [  AXI_ADDR_W-1:0]                 beat_addr_next;
  logic         [       LEN_W-1:0]                 beats_left;
  logic                                            beat_last;
  beat_decode_t                                    beat;
  logic                                            beat_advance;
  logic                                            access_ready;

  logic                                            write_open;
  logic         [       LEN_W-1:0]                 write_accept_left;
  logic                                            write_fifo_ready;
  logic                                            write_fifo_valid;
  logic         [WRITE_FIFO_W-1:0]                 write_fifo_data;
  logic                                            write_pop;
  logic         [  AXI_DATA_W-1:0]                 write_data;
  logic         [      STRB_W-1:0]                 write_strb;
  logic         [             1:0]                 write_status;
  logic         [             1:0]                 write_worst;
  logic         [             1:0]                 write_worst_next;
  logic         [      GAIN_W-1:0]                 write_gain;
  logic                                            write_gain_outside;
  logic                                            write_clear;
  logic                                            write_mask;
  logic                                            write_rmw_read;
  slice_word_t  [    NUM_SETS-1:0]                 merge_word;
  logic                                            target_active;
  logic                                            target_owned;
  logic                                            target_pending;
  logic                                            error_beat;
  logic                                            gain_bad_beat;

  logic         [             1:0]                 read_status;
  logic                                            read_credit;
  logic                                            read_issue;
  read_meta_t                                      read_meta_s0;
  read_meta_t                                      read_meta_s1;
  read_meta_t                                      read_meta_s2;
  logic                                            read_valid_s1;
  logic                                            read_valid_s2;
  logic         [  AXI_DATA_W-1:0]                 read_data_s2;
  logic         [READ_COUNT_W-1:0]                 read_fifo_count;
  logic         [ READ_FIFO_W-1:0]                 read_fifo_pop_data;
  logic                                            read_fifo_last;
  logic         [             1:0]                 read_fifo_resp;
  logic         [  MASK_WORDS-1:0][AXI_DATA_W-1:0] mask_words;

  // Accept addresses into one buffer per channel
  assign write_addr_take = s_axi_awvalid && s_axi_awready;
  assign read_addr_take = s_axi_arvalid && s_axi_arready;
  assign write_addr_full_next = (write_addr_full && !write_start) || write_addr_take;
  assign read_addr_full_next = (read_addr_full && !read_start) || read_addr_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_full <= 1'b0;
      read_addr_full  <= 1'b0;
      s_axi_awready   <= 1'b0;
      s_axi_arready   <= 1'b0;
    end else begin
      write_addr_full <= write_addr_full_next;
      read_addr_full  <= read_addr_full_next;
      s_axi_awready   <= !write_addr_full_next;
      s_axi_arready   <= !read_addr_full_next;
    end
  end

  always_ff @(posedge clk) begin
    if (write_addr_take) begin
      write_addr_q.id <= s_axi_awid;
      write_addr_q.addr <= s_axi_awaddr;
      write_addr_q.len <= s_axi_awlen;
      write_addr_q.burst_ok <= (s_axi_awburst == BURST_INCR) && (s_axi_awsize == SIZE_8_BYTES);
    end
  end

  always_ff @(posedge clk) begin
    if (read_addr_take) begin
      read_addr_q.id <= s_axi_arid;
      read_addr_q.addr <= s_axi_araddr;
      read_addr_q.len <= s_axi_arlen;
      read_addr_q.burst_ok <= (s_axi_arburst == BURST_INCR) && (s_axi_arsize == SIZE_8_BYTES);
    end
  end

  // Note whether a read was already waiting when the write address arrived, the write wins a tie
  // Clear the note when that read starts, because any later read is younger than the write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_older <= 1'b0;
    end else if (write_addr_take) begin
      read_older <= read_addr_full && !read_start;
    end else if (read_start) begin
      read_older <= 1'b0;
    end
  end

  assign write_start = (burst_state == BURST_IDLE) && write_addr_full &&
      !(read_addr_full && read_older);
  assign read_start = (burst_state == BURST_IDLE) && read_addr_full && !write_start;

  // Write data buffer, open only for the beats of the burst in service
  vhc_fifo #(
      .DEPTH  (WRITE_FIFO_DEPTH),
      .WIDTH  (WRITE_FIFO_W),
      .USE_RAM(1'b0)
  ) u_write_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s_axi_wvalid && write_open),
      .push_ready(write_fifo_ready),
      .push_data ({s_axi_wstrb, s_axi_wdata}),
      .pop_valid (write_fifo_valid),
      .pop_ready (write_pop),
      .pop_data  (write_fifo_data),
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign s_axi_wready = write_fifo_ready && write_open;
  assign {write_strb, write_data} = write_fifo_data;

  // Count the data beats of the burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      write_accept_left <= '0;
    end else if (write_start) begin
      write_open <= 1'b1;
      write_accept_left <= write_addr_q.len;
    end else if (s_axi_wvalid && s_axi_wready) begin
      write_open <= write_accept_left != '0;
      write_accept_left <= write_accept_left - 1'b1;
    end
  end

  // Check the beat against the state of its table
  assign target_active  = |(beat.table_select & (beat.bank ? table_axi_active : ~table_axi_active));
  assign target_owned   = |(beat.table_select & table_axi_owned);
  assign target_pending = |(beat.table_select & table_axi_pending);
  assign access_ready   = |(beat.table_select & bank_axi_ready);

  always_comb begin
    if (!burst_ok) begin
      write_status = RESP_SLVERR;
    end else if (beat.undefined) begin
      write_status = RESP_DECERR;
    end else if (write_strb != '1) begin
      write_status = RESP_SLVERR;
    end else if ((beat.region != REGION_MASK) && (target_active || target_owned ||
                                                   target_pending)) begin
      write_status = RESP_SLVERR;
    end else begin
      write_status = RESP_OKAY;
    end
  end

  always_comb begin
    if (!burst_ok) begin
      read_status = RESP_SLVERR;
    end else if (beat.undefined) begin
      read_status = RESP_DECERR;
    end else begin
      read_status = RESP_OKAY;
    end
  end

  assign write_worst_next = (write_status > write_worst) ? write_status : write_worst;

  // Clamp uploaded gains
  assign write_gain = write_data[GAIN_W-1:0];
  assign write_gain_outside = (write_gain < ctrl_axi_gain_min) || (write_gain > ctrl_axi_gain_max);

  always_comb begin
    if (beat.region == REGION_FLAT) begin
      axi_bank_chan_wdata = {write_data[FLAT_BAD_BIT] || write_gain_outside, write_gain};
    end else begin
      axi_bank_chan_wdata = {1'b0, write_data[OFS_W-1:0]};
    end
  end

  assign axi_bank_slice_wdata = merge_word;
  assign axi_bank_select = beat.bank;
  assign axi_bank_addr = beat.ram_addr;

  // Serve the beat at the head of the burst
  assign read_credit = (read_fifo_count + READ_COUNT_W'(read_valid_s1) +
                        READ_COUNT_W'(read_valid_s2)) < READ_COUNT_W'(READ_FIFO_DEPTH);

  always_comb begin
    axi_bank_valid = '0;
    axi_bank_write = 1'b0;
    write_pop = 1'b0;
    write_clear = 1'b0;
    write_mask = 1'b0;
    write_rmw_read = 1'b0;
    read_issue = 1'b0;
    beat_advance = 1'b0;
    error_beat = 1'b0;
    gain_bad_beat = 1'b0;

    case (burst_state)
      BURST_WRITE: begin
        if (write_fifo_valid) begin
          if (write_status != RESP_OKAY) begin
            write_pop  = 1'b1;
            error_beat = 1'b1;
          end else if (beat.region == REGION_MASK) begin
            write_pop  = 1'b1;
            write_mask = 1'b1;
          end else if (beat.region == REGION_SLICE) begin
            axi_bank_valid = beat.table_select;
            write_rmw_read = access_ready;
          end else begin
            axi_bank_valid = beat.table_select;
            axi_bank_write = 1'b1;
            write_pop = access_ready;
            write_clear = access_ready;
            gain_bad_beat = access_ready && (beat.region == REGION_FLAT) && write_gain_outside;
          end
        end
        beat_advance = write_pop;
      end

      // The table state is checked again, because it can change while the word is read
      BURST_RMW_WRITE: begin
        if (write_status != RESP_OKAY) begin
          write_pop  = 1'b1;
          error_beat = 1'b1;
        end else begin
          axi_bank_valid = beat.table_select;
          axi_bank_write = 1'b1;
          write_pop = access_ready;
          write_clear = access_ready;
        end
        beat_advance = write_pop;
      end

      BURST_READ: begin
        if (read_credit) begin
          if ((read_status != RESP_OKAY) || (beat.region == REGION_MASK)) begin
            read_issue = 1'b1;
            error_beat = read_status != RESP_OKAY;
          end else begin
            axi_bank_valid = beat.table_select;
            read_issue = access_ready;
          end
        end
        beat_advance = read_issue;
      end

      default: begin
      end
    endcase
  end

  // Advance the burst state
  assign beat_last = beats_left == '0;
  assign beat_addr_next = beat_addr + AXI_ADDR_W'(BEAT_BYTES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_state  <= BURST_IDLE;
      s_axi_bvalid <= 1'b0;
    end else begin
      case (burst_state)
        BURST_IDLE: begin
          if (write_start) begin
            burst_state <= BURST_WRITE;
          end else if (read_start) begin
            burst_state <= BURST_READ;
          end
        end

        BURST_WRITE: begin
          if (write_rmw_read) begin
            burst_state <= BURST_RMW_WAIT;
          end else if (beat_advance && beat_last) begin
            burst_state  <= BURST_WRITE_RESP;
            s_axi_bvalid <= 1'b1;
          end
        end

        BURST_RMW_WAIT: begin
          burst_state <= BURST_RMW_MERGE;
        end

        BURST_RMW_MERGE: begin
          burst_state <= BURST_RMW_WRITE;
        end

        BURST_RMW_WRITE: begin
          if (beat_advance && beat_last) begin
            burst_state  <= BURST_WRITE_RESP;
            s_axi_bvalid <= 1'b1;
          end else if (beat_advance) begin
            burst_state <= BURST_WRITE;
          end
        end

        BURST_WRITE_RESP: begin
          if (s_axi_bready) begin
            burst_state  <= BURST_IDLE;
            s_axi_bvalid <= 1'b0;
          end
        end

        BURST_READ: begin
          if (beat_advance && beat_last) begin
            burst_state <= BURST_READ_DRAIN;
          end
        end

        BURST_READ_DRAIN: begin
          if (s_axi_rvalid && s_axi_rready && s_axi_rlast) begin
            burst_state <= BURST_IDLE;
          end
        end

        default: begin
          burst_state <= BURST_IDLE;
        end
      endcase
    end
  end

  // Load the burst and step its beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_id <= '0;
      burst_ok <= 1'b0;
      beat_addr <= '0;
      beats_left <= '0;
      beat <= '0;
    end else if (write_start) begin
      burst_id <= write_addr_q.id;
      burst_ok <= write_addr_q.burst_ok;
      beat_addr <= write_addr_q.addr;
      beats_left <= write_addr_q.len;
      beat <= decode_beat(write_addr_q.addr);
    end else if (read_start) begin
      burst_id <= read_addr_q.id;
      burst_ok <= read_addr_q.burst_ok;
      beat_addr <= read_addr_q.addr;
      beats_left <= read_addr_q.len;
      beat <= decode_beat(read_addr_q.addr);
    end else if (beat_advance) begin
      beat_addr <= beat_addr_next;
      beats_left <= beats_left - 1'b1;
      beat <= decode_beat(beat_addr_next);
    end
  end

  // Collect the write response, the worst beat wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_worst <= RESP_OKAY;
      s_axi_bresp <= RESP_OKAY;
    end else if (write_start) begin
      write_worst <= RESP_OKAY;
    end else if (beat_advance && (burst_state != BURST_READ)) begin
      write_worst <= write_worst_next;
      if (beat_last) begin
        s_axi_bresp <= write_worst_next;
      end
    end
  end

  assign s_axi_bid = burst_id;

  // Merge one slice entry into the word read from the shadow
  always_ff @(posedge clk) begin
    if (burst_state == BURST_RMW_MERGE) begin
      merge_word <= bank_axi_slice_rdata;
      for (int set = 0; set < NUM_SETS; set++) begin
        if (beat.set == 1'(set)) begin
          merge_word[set][beat.entry].offset <= write_data[SOFS_W-1:0];
          merge_word[set][beat.entry].gain   <= write_data[SLICE_GAIN_LSB+:SGAIN_W];
        end
      end
    end
  end

  // Clear the complete bit of a written bank
  for (genvar bank = 0; bank < 2; bank++) begin : g_clear
    assign axi_table_clear[bank] = (write_clear && (beat.bank == 1'(bank))) ?
        beat.table_select : '0;
  end

  assign axi_table_clear_set = beat.set;

  // Write the converter enable mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_table_mask <= '1;
    end else if (write_mask) begin
      for (int conv = 0; conv < NUM_CONV; conv++) begin
        if (beat.index == INDEX_W'(conv / AXI_DATA_W)) begin
          axi_table_mask[conv] <= write_data[conv%AXI_DATA_W];
        end
      end
    end
  end

  always_comb begin
    mask_words = '0;
    for (int conv = 0; conv < NUM_CONV; conv++) begin
      mask_words[conv/AXI_DATA_W][conv%AXI_DATA_W] = axi_table_mask[conv];
    end
  end

  // Report failed beats and clamped gains
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_table_error <= 1'b0;
      axi_table_gain_bad <= 1'b0;
    end else begin
      axi_table_error <= error_beat;
      axi_table_gain_bad <= gain_bad_beat;
    end
  end

  // Carry read beats along the RAM latency
  always_comb begin
    read_meta_s0.last = beat_last;
    read_meta_s0.resp = read_status;
    if (read_status != RESP_OKAY) begin
      read_meta_s0.source = SOURCE_ZERO;
    end else if (beat.region == REGION_MASK) begin
      read_meta_s0.source = SOURCE_MASK;
    end else begin
      read_meta_s0.source = SOURCE_RAM;
    end
    read_meta_s0.region = beat.region;
    read_meta_s0.set = beat.set;
    read_meta_s0.entry = beat.entry;
    read_meta_s0.index = beat.index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_valid_s2 <= 1'b0;
    end else begin
      read_valid_s1 <= read_issue;
      read_valid_s2 <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_meta_s1 <= read_meta_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      read_meta_s2 <= read_meta_s1;
    end
  end

  // Format the entry as its 64-bit word
  always_comb begin
    read_data_s2 = '0;
    case (read_meta_s2.source)
      SOURCE_MASK: begin
        for (int word = 0; word < MASK_WORDS; word++) begin
          if (read_meta_s2.index == INDEX_W'(word)) begin
            read_data_s2 = mask_words[word];
          end
        end
      end
      SOURCE_RAM: begin
        for (int set = 0; set < NUM_SETS; set++) begin
          if (read_meta_s2.set == 1'(set)) begin
            case (read_meta_s2.region)
              REGION_DARK: begin
                read_data_s2[OFS_W-1:0] = bank_axi_chan_rdata[2*set][OFS_W-1:0];
              end
              REGION_FLAT: begin
                read_data_s2[GAIN_W-1:0]   = bank_axi_chan_rdata[2*set+1][GAIN_W-1:0];
                read_data_s2[FLAT_BAD_BIT] = bank_axi_chan_rdata[2*set+1][GAIN_W];
              end
              default: begin
                read_data_s2[SOFS_W-1:0] = bank_axi_slice_rdata[set][read_meta_s2.entry].offset;
                read_data_s2[SLICE_GAIN_LSB+:SGAIN_W] =
                    bank_axi_slice_rdata[set][read_meta_s2.entry].gain;
              end
            endcase
          end
        end
      end
      default: begin
        read_data_s2 = '0;
      end
    endcase
  end

  // Read data buffer, sized by the credit check so a push always finds room
  vhc_fifo #(
      .DEPTH  (READ_FIFO_DEPTH),
      .WIDTH  (READ_FIFO_W),
      .USE_RAM(1'b0)
  ) u_read_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_valid_s2),
      // verilator lint_off PINCONNECTEMPTY
      .push_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .push_data ({read_meta_s2.last, read_meta_s2.resp, read_data_s2}),
      .pop_valid (s_axi_rvalid),
      .pop_ready (s_axi_rready),
      .pop_data  (read_fifo_pop_data),
      .count     (read_fifo_count)
  );

  // Hold last and response low between beats, because the buffer's flops have no reset
  assign {read_fifo_last, read_fifo_resp, s_axi_rdata} = read_fifo_pop_data;
  assign s_axi_rlast = s_axi_rvalid && read_fifo_last;
  assign s_axi_rresp = s_axi_rvalid ? read_fifo_resp : RESP_OKAY;
  assign s_axi_rid = burst_id;

endmodule
