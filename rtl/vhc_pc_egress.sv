// Compressor output FIFO and stream

module vhc_pc_egress
  import vhc_pc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         [   PC_WORD_COUNT_W-1:0] pack_egress_word_count,
    input pc_out_word_t [PC_WORDS_PER_CYCLE-1:0] pack_egress_words,
    input logic         [   PC_WORD_COUNT_W-1:0] pack_egress_release,

    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,
    output logic [PC_OUT_W-1:0] m_axis_tdata,
    output logic                m_axis_tuser,
    output logic                m_axis_tlast,

    output logic [PC_CREDIT_RETURN_W-1:0] egress_frame_credit_return,
    output logic                          egress_ctrl_empty,
    output logic                          egress_ctrl_event_word_out,
    output logic                          egress_ctrl_event_packet_out
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = PC_OUT_DEPTH / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned INDEX_W = $clog2(PC_OUT_DEPTH);
  localparam int unsigned RAM_COUNT_W = INDEX_W + 1;
  localparam int unsigned WRITE_PORTS = 2;
  localparam int unsigned PENDING_W = 3;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_INDEX_W = $clog2(PREFETCH_DEPTH);
  localparam int unsigned PREFETCH_COUNT_W = PREFETCH_INDEX_W + 1;

  // First and last flags of a word
  typedef struct packed {
    logic first;
    logic last;
  } word_flags_t;

  if (PC_OUT_DEPTH != BANKS * 2 ** BANK_ADDR_W) begin : g_depth_check
    $error("vhc_pc_egress: PC_OUT_DEPTH must be a power of two, at least 4");
  end

  if (PC_CREDITS > PC_OUT_DEPTH + PC_OUT_SKID) begin : g_credit_check
    $error("vhc_pc_egress: more credits than the banks and the skid hold");
  end

  if (PC_OUT_SKID != 1 || PC_WORDS_PER_CYCLE != WRITE_PORTS + PC_OUT_SKID) begin : g_skid_check
    $error("vhc_pc_egress: the write port takes two words and the skid one");
  end

  // Write side
  logic                                                   skid_valid;
  pc_out_word_t                                           skid_word;
  logic         [         PENDING_W-1:0]                  pending_count;
  pc_out_word_t [PC_WORDS_PER_CYCLE-1:0]                  pending_words;
  logic         [         PENDING_W-1:0]                  write_count;
  logic         [         PENDING_W-1:0]                  accept_count;
  logic         [         PENDING_W-1:0]                  skid_count_next;
  logic                                                   bypass_open;
  logic                                                   bypass;
  logic         [         PENDING_W-1:0]                  ram_write_count;
  logic         [       RAM_COUNT_W-1:0]                  ram_free;

  // RAM banks
  logic         [           INDEX_W-1:0]                  ram_write_index;
  logic         [       BANK_ADDR_W-1:0]                  write_row;
  logic         [           INDEX_W-1:0]                  ram_read_index;
  logic         [       RAM_COUNT_W-1:0]                  ram_count;
  logic                                                   ram_read;
  logic                                                   read_valid_s1;
  logic                                                   read_valid_s2;
  logic                                                   read_bank_s1;
  logic                                                   read_bank_s2;
  logic         [             BANKS-1:0]                  bank_we;
  logic         [             BANKS-1:0][BANK_ADDR_W-1:0] bank_waddr;
  pc_out_word_t [             BANKS-1:0]                  bank_wdata;
  logic         [             BANKS-1:0]                  bank_re;
  logic         [             BANKS-1:0][   PC_OUT_W-1:0] bank_rdata;
  logic         [             BANKS-1:0][    INDEX_W-1:0] flag_waddr;
  word_flags_t  [             BANKS-1:0]                  bank_wflags;
  word_flags_t                                            flag_entries         [  PC_OUT_DEPTH];
  word_flags_t                                            read_flags_s1;
  word_flags_t                                            read_flags_s2;
  pc_out_word_t                                           ram_rdata;

  // Prefetch buffer and output register
  pc_out_word_t                                           prefetch_entries     [PREFETCH_DEPTH];
  logic         [  PREFETCH_INDEX_W-1:0]                  prefetch_write_index;
  logic         [  PREFETCH_INDEX_W-1:0]                  prefetch_read_index;
  logic         [  PREFETCH_COUNT_W-1:0]                  prefetch_count;
  logic         [  PREFETCH_COUNT_W-1:0]                  prefetch_reserved;
  logic         [  PREFETCH_COUNT_W-1:0]                  prefetch_room;
  logic         [         PENDING_W-1:0]                  prefetch_write_count;
  pc_out_word_t [       WRITE_PORTS-1:0]                  prefetch_wdata;
  logic                                                   prefetch_pop;
  pc_out_word_t                                           head_word;
  logic                                                   axis_handshake;

  // Line up the skid word ahead of this cycle's words
  assign pending_count = PENDING_W'(skid_valid) + PENDING_W'(pack_egress_word_count);

  always_comb begin
    if (skid_valid) begin
      pending_words[0] = skid_word;
      pending_words[1] = pack_egress_words[0];
      pending_words[2] = pack_egress_words[1];
    end else begin
      pending_words = pack_egress_words;
    end
  end

  // Take up to two words a cycle
  assign write_count = (pending_count > PENDING_W'(WRITE_PORTS)) ? PENDING_W'(WRITE_PORTS)
                                                                  : pending_count;

  // Send words straight to the prefetch buffer while nothing older waits in the banks
  assign prefetch_room = PREFETCH_COUNT_W'(PREFETCH_DEPTH) - prefetch_count;
  assign bypass_open = (ram_count == '0) && !read_valid_s1 && !read_valid_s2;
  assign bypass = bypass_open && (write_count != '0) && (prefetch_room >= write_count);

  // Write the banks only into free entries, counted without this cycle's read
  // A free entry then never shares an address with the entry being read.
  assign ram_free = RAM_COUNT_W'(PC_OUT_DEPTH) - ram_count;

  always_comb begin
    if (bypass) begin
      ram_write_count = '0;
    end else if (ram_free < RAM_COUNT_W'(write_count)) begin
      ram_write_count = PENDING_W'(ram_free);
    end else begin
      ram_write_count = write_count;
    end
  end

  assign accept_count = bypass ? write_count : ram_write_count;
  assign skid_count_next = pending_count - accept_count;

  // Hold the word that found no write port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else begin
      skid_valid <= skid_count_next != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_count_next != '0) begin
      skid_word <= pending_words[accept_count[1:0]];
    end
  end

  // Steer each word to the bank of its index
  // Bank 0 is one row ahead when the first word goes to bank 1.
  assign write_row = ram_write_index[INDEX_W-1:1];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic first_here;

    assign first_here = ram_write_index[0] == 1'(bank);
    assign bank_we[bank] = first_here ? (ram_write_count >= PENDING_W'(1))
                                      : (ram_write_count >= PENDING_W'(2));
    assign bank_waddr[bank] = write_row + BANK_ADDR_W'(bank == 0 && ram_write_index[0]);
    assign bank_wdata[bank] = first_here ? pending_words[0] : pending_words[1];
    assign bank_re[bank] = ram_read && (ram_read_index[0] == 1'(bank));
    assign flag_waddr[bank] = {bank_waddr[bank], 1'(bank)};
    assign bank_wflags[bank] = '{first: bank_wdata[bank].first, last: bank_wdata[bank].last};

    vhc_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(PC_OUT_W)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (bank_re[bank]),
        .raddr(ram_read_index[INDEX_W-1:1]),
        .rdata(bank_rdata[bank]),
        .we   (bank_we[bank]),
        .waddr(bank_waddr[bank]),
        .wdata(bank_wdata[bank].data)
    );
  end

  // Keep the flags of the bank words in flops
  // Two more bits would take a second 64-bit macro lane in each bank, so only the data goes
  // to the banks. The flags follow the same addresses and the same two-cycle read.
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_we[bank]) begin
        flag_entries[flag_waddr[bank]] <= bank_wflags[bank];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      read_flags_s1 <= flag_entries[ram_read_index];
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      read_flags_s2 <= read_flags_s1;
    end
  end

  // Advance bank pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_index <= '0;
    end else if (ram_write_count != '0) begin
      ram_write_index <= ram_write_index + INDEX_W'(ram_write_count);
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
    end else if (ram_write_count != '0 || ram_read) begin
      ram_count <= ram_count + RAM_COUNT_W'(ram_write_count) - RAM_COUNT_W'(ram_read);
    end
  end

  // Read ahead while the prefetch buffer has room for every read in flight
  assign prefetch_reserved = prefetch_count
      + PREFETCH_COUNT_W'(read_valid_s1)
      + PREFETCH_COUNT_W'(read_valid_s2);
  assign ram_read = (ram_count != '0) && (prefetch_reserved < PREFETCH_COUNT_W'(PREFETCH_DEPTH));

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
      read_bank_s1 <= ram_read_index[0];
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      read_bank_s2 <= read_bank_s1;
    end
  end

  assign ram_rdata = '{
          first: read_flags_s2.first,
          last: read_flags_s2.last,
          data: bank_rdata[read_bank_s2]
      };

  // Fill the prefetch buffer from the banks or the bypass
  assign prefetch_write_count = bypass ? write_count : PENDING_W'(read_valid_s2);
  assign prefetch_wdata[0] = read_valid_s2 ? ram_rdata : pending_words[0];
  assign prefetch_wdata[1] = pending_words[1];

  always_ff @(posedge clk) begin
    if (prefetch_write_count >= PENDING_W'(1)) begin
      prefetch_entries[prefetch_write_index] <= prefetch_wdata[0];
    end
    if (prefetch_write_count >= PENDING_W'(2)) begin
      prefetch_entries[prefetch_write_index+1'b1] <= prefetch_wdata[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_write_index <= '0;
    end else if (prefetch_write_count != '0) begin
      prefetch_write_index <= prefetch_write_index + PREFETCH_INDEX_W'(prefetch_write_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_read_index <= '0;
    end else if (prefetch_pop) begin
      prefetch_read_index <= prefetch_read_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_count <= '0;
    end else if (prefetch_write_count != '0 || prefetch_pop) begin
      prefetch_count <= prefetch_count + prefetch_write_count - PREFETCH_COUNT_W'(prefetch_pop);
    end
  end

  // Load the output register when it empties or drains
  assign head_word = prefetch_entries[prefetch_read_index];
  assign prefetch_pop = (!m_axis_tvalid || m_axis_tready) && (prefetch_count != '0);
  assign axis_handshake = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
    end else if (!m_axis_tvalid || m_axis_tready) begin
      m_axis_tvalid <= prefetch_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_pop) begin
      m_axis_tdata <= head_word.data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tuser <= 1'b0;
      m_axis_tlast <= 1'b0;
    end else if (prefetch_pop) begin
      m_axis_tuser <= head_word.first;
      m_axis_tlast <= head_word.last;
    end
  end

  // Return the unused part of each release and every word sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_frame_credit_return <= '0;
    end else begin
      egress_frame_credit_return <= PC_CREDIT_RETURN_W'(pack_egress_release)
          - PC_CREDIT_RETURN_W'(pack_egress_word_count)
          + PC_CREDIT_RETURN_W'(axis_handshake);
    end
  end

  // Report events one cycle after the handshake, as every unit does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_ctrl_event_word_out   <= 1'b0;
      egress_ctrl_event_packet_out <= 1'b0;
    end else begin
      egress_ctrl_event_word_out   <= axis_handshake;
      egress_ctrl_event_packet_out <= axis_handshake && m_axis_tlast;
    end
  end

  // Report state
  assign egress_ctrl_empty = !skid_valid && bypass_open && (prefetch_count == '0) && !m_axis_tvalid;

endmodule
