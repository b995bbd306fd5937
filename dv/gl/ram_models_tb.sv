// RAM wrappers on the macro models

module ram_models_tb #(
    parameter int unsigned DEPTH      = 4096,
    parameter int unsigned WIDTH      = 39,
    parameter bit          TWO_PORT   = 1'b0,
    parameter int unsigned OPERATIONS = 20000
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LATENCY = 2;
  localparam int unsigned CLOCK_HALF_NS = 1;

  logic                      clk;
  logic                      rst_n;
  logic                      read;
  logic                      write;
  logic        [ ADDR_W-1:0] read_address;
  logic        [ ADDR_W-1:0] write_address;
  logic        [  WIDTH-1:0] write_data;
  logic        [  WIDTH-1:0] read_data;
  logic        [  WIDTH-1:0] expected_memory[DEPTH];
  logic        [  WIDTH-1:0] expected_queue [    $];
  logic        [LATENCY-1:0] read_pipe;
  int unsigned               reads;
  int unsigned               mismatches;

  // Device under test
  if (TWO_PORT) begin : g_1r1w
    vhc_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (read),
        .raddr(read_address),
        .rdata(read_data),
        .we   (write),
        .waddr(write_address),
        .wdata(write_data)
    );
  end else begin : g_sp
    vhc_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (read || write),
        .we   (write),
        .addr (write ? write_address : read_address),
        .wdata(write_data),
        .rdata(read_data)
    );
  end

  // Clock
  initial clk = 1'b0;
  always #(CLOCK_HALF_NS) clk = !clk;

  // Keep the expected contents and the reads in flight
  always @(posedge clk) begin
    if (read) begin
      expected_queue.push_back(expected_memory[read_address]);
    end
    if (write) begin
      expected_memory[write_address] <= write_data;
    end
    read_pipe <= {read_pipe[LATENCY-2:0], read};
  end

  // Compare each read two cycles after its request
  always @(negedge clk) begin
    if (rst_n && read_pipe[LATENCY-1]) begin
      reads++;
      if (read_data !== expected_queue[0]) begin
        mismatches++;
        if (mismatches <= 5) begin
          $display("ram_models_tb: read %0d gave %h, expected %h", reads, read_data,
                   expected_queue[0]);
        end
      end
      void'(expected_queue.pop_front());
    end
  end

  // Fill every word, then mix reads and writes at random
  initial begin
    rst_n = 1'b0;
    read = 1'b0;
    write = 1'b0;
    read_address = '0;
    write_address = '0;
    write_data = '0;
    read_pipe = '0;
    reads = 0;
    mismatches = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned operation = 0; operation < DEPTH + OPERATIONS; operation++) begin
      @(negedge clk);
      write = operation < DEPTH || $urandom_range(0, 2) == 0;
      write_address = operation < DEPTH ? ADDR_W'(operation) :
          ADDR_W'($urandom_range(0, DEPTH - 1));
      write_data = {(WIDTH + 31) / 32{$urandom}};
      read = operation >= DEPTH && (TWO_PORT || !write) && $urandom_range(0, 3) != 0;
      read_address = ADDR_W'($urandom_range(0, DEPTH - 1));

      // The register file leaves a read and a write of one word undefined
      if (TWO_PORT && read && write && read_address == write_address) begin
        read = 1'b0;
      end
    end
    @(negedge clk);
    read  = 1'b0;
    write = 1'b0;
    repeat (LATENCY + 2) @(negedge clk);
    $display("ram_models_tb: %0d x %0d %0s: %0d reads, %0d mismatches, %0s", DEPTH, WIDTH,
             TWO_PORT ? "one-read one-write" : "single-port", reads, mismatches,
             (mismatches == 0 && reads > OPERATIONS / 4) ? "PASS" : "FAIL");
    $finish;
  end

endmodule
