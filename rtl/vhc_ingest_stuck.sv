// Stuck-code history

module vhc_ingest_stuck
  import vhc_pkg::*;
#(
    parameter  int unsigned NUM_CONV     = 512,
    localparam int unsigned HALF_CHAN    = NUM_CONV * CHAN_PER_CONV / 2,
    localparam int unsigned HALF_INDEX_W = $clog2(HALF_CHAN),
    localparam int unsigned RUN_W        = 5,
    localparam int unsigned HIST_CODE_W  = 11
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [       RUN_W-1:0] stuck_views,
    input  logic                    lookup_valid_s1,
    input  logic                    lookup_bank_s1,
    input  logic                    lookup_upper_s1,
    input  logic [HALF_INDEX_W-1:0] lookup_index_s1,
    input  logic [ HIST_CODE_W-1:0] lookup_code_s1,
    input  logic                    lookup_last_s1,
    output logic                    stuck_s3
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned HALVES = 2;

  typedef struct packed {
    logic [HIST_CODE_W-1:0] code;
    logic [RUN_W-1:0]       run;
  } history_entry_t;

  localparam int unsigned ENTRY_W = $bits(history_entry_t);

  logic           [       BANKS-1:0]             primed;
  history_entry_t [       BANKS-1:0]             first_entry;
  logic                                          first_s1;

  logic                                          valid_s2;
  logic                                          bank_s2;
  logic                                          upper_s2;
  logic                                          first_s2;
  logic           [HALF_INDEX_W-1:0]             index_s2;
  logic           [ HIST_CODE_W-1:0]             code_s2;
  logic                                          last_s2;

  logic                                          valid_s3;
  logic                                          bank_s3;
  logic                                          upper_s3;
  logic                                          first_s3;
  logic           [HALF_INDEX_W-1:0]             index_s3;
  logic           [ HIST_CODE_W-1:0]             code_s3;
  logic                                          last_s3;

  logic                                          valid_s4;
  logic                                          bank_s4;
  logic                                          upper_s4;
  logic                                          first_s4;
  logic           [HALF_INDEX_W-1:0]             index_s4;
  logic                                          last_s4;
  history_entry_t                                entry_s4;

  logic           [       BANKS-1:0][HALVES-1:0] ram_read;
  logic           [       BANKS-1:0][HALVES-1:0] ram_write;
  history_entry_t [       BANKS-1:0][HALVES-1:0] ram_rdata;
  history_entry_t                                previous_s3;
  history_entry_t                                entry_s3;
  logic                                          match_s3;
  logic           [       RUN_W-1:0]             run_next_s3;

  // Channel 0 of a view takes its history from a register, never from the RAM
  // The write of the previous view's last sample lands three cycles after its read, which can be
  // the cycle of the next view's first read, so that read would meet a write on a short view.
  assign first_s1 = !lookup_upper_s1 && (lookup_index_s1 == '0);

  // Carry the lookup to the compare and the write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s2 <= lookup_valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_s2  <= 1'b0;
      upper_s2 <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else if (lookup_valid_s1) begin
      bank_s2  <= lookup_bank_s1;
      upper_s2 <= lookup_upper_s1;
      first_s2 <= first_s1;
      last_s2  <= lookup_last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s1) begin
      index_s2 <= lookup_index_s1;
      code_s2  <= lookup_code_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_s3  <= 1'b0;
      upper_s3 <= 1'b0;
      first_s3 <= 1'b0;
      last_s3  <= 1'b0;
    end else if (valid_s2) begin
      bank_s3  <= bank_s2;
      upper_s3 <= upper_s2;
      first_s3 <= first_s2;
      last_s3  <= last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      index_s3 <= index_s2;
      code_s3  <= code_s2;
    end
  end

  // Register the write so the compare logic does not drive every macro of the history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_s4  <= 1'b0;
      upper_s4 <= 1'b0;
      first_s4 <= 1'b0;
      last_s4  <= 1'b0;
    end else if (valid_s3) begin
      bank_s4  <= bank_s3;
      upper_s4 <= upper_s3;
      first_s4 <= first_s3;
      last_s4  <= last_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      index_s4 <= index_s3;
      entry_s4 <= entry_s3;
    end
  end

  // History banks, each split in a lower and an upper channel half
  // A sample writes its own bank three cycles after it read the other one. The next view reads
  // this bank from at least three cycles after the last read, and its channel 0 uses the register
  // copy, so a read never meets a write and every read sees the previous view's entry.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar half = 0; half < HALVES; half++) begin : g_half
      logic [HALF_INDEX_W-1:0] ram_addr;

      assign ram_read[bank][half] = lookup_valid_s1 && !first_s1 && (lookup_bank_s1 != 1'(bank))
          && (lookup_upper_s1 == 1'(half));
      assign ram_write[bank][half] = valid_s4 && (bank_s4 == 1'(bank)) && (upper_s4 == 1'(half));
      assign ram_addr = ram_write[bank][half] ? index_s4 : lookup_index_s1;

      vhc_ram_sp #(
          .DEPTH(HALF_CHAN),
          .WIDTH(ENTRY_W)
      ) u_history (
          .clk  (clk),
          .rst_n(rst_n),
          .ce   (ram_read[bank][half] || ram_write[bank][half]),
          .we   (ram_write[bank][half]),
          .addr (ram_addr),
          .wdata(entry_s4),
          .rdata(ram_rdata[bank][half])
      );
    end
  end

  // Keep the channel 0 entry of each bank
  always_ff @(posedge clk) begin
    if (valid_s4 && first_s4) begin
      first_entry[bank_s4] <= entry_s4;
    end
  end

  // Extend or restart the run
  // The primed bit is taken here rather than at the read, so a view that primes the bank just
  // ahead of the next view's first samples still counts for them.
  always_comb begin
    if (first_s3) begin
      previous_s3 = first_entry[!bank_s3];
    end else begin
      previous_s3 = ram_rdata[!bank_s3][upper_s3];
    end
  end

  assign match_s3 = primed[!bank_s3] && (previous_s3.code == code_s3);

  always_comb begin
    run_next_s3 = '0;
    if (match_s3) begin
      run_next_s3 = (previous_s3.run == '1) ? previous_s3.run : previous_s3.run + 1'b1;
    end
  end

  assign entry_s3 = '{code: code_s3, run: run_next_s3};
  assign stuck_s3 = valid_s3 && (stuck_views != '0) && (run_next_s3 >= stuck_views);

  // Prime a bank when a view has written every channel of it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed <= '0;
    end else if (valid_s4 && last_s4) begin
      primed[bank_s4] <= 1'b1;
    end
  end

endmodule
