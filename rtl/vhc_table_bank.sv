// Table bank pair and port arbitration

module vhc_table_bank #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 24,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Bank roles
    input logic active_bank,
    input logic swap_take,

    // Datapath and engine reads of the active bank
    input  logic              datapath_read,
    input  logic [ADDR_W-1:0] datapath_addr,
    input  logic              engine_read_valid,
    input  logic [ADDR_W-1:0] engine_read_addr,
    output logic              engine_read_ready,
    output logic [ WIDTH-1:0] active_rdata,

    // Engine write of the shadow bank
    input logic              engine_write_valid,
    input logic [ADDR_W-1:0] engine_write_addr,
    input logic [ WIDTH-1:0] engine_write_data,

    // AXI access of either bank
    input  logic              axi_valid,
    input  logic              axi_write,
    input  logic              axi_bank,
    input  logic [ADDR_W-1:0] axi_addr,
    input  logic [ WIDTH-1:0] axi_wdata,
    output logic              axi_ready,
    output logic [ WIDTH-1:0] axi_rdata
);

  localparam int unsigned BANKS = 2;

  logic [ BANKS-1:0] bank_active;
  logic [ BANKS-1:0] datapath_ce;
  logic [ BANKS-1:0] engine_read_ce;
  logic [ BANKS-1:0] engine_write_ce;
  logic [ BANKS-1:0] axi_ce;
  logic [ BANKS-1:0] ram_ce;
  logic [ BANKS-1:0] ram_we;
  logic [ADDR_W-1:0] ram_addr        [BANKS];
  logic [ WIDTH-1:0] ram_wdata       [BANKS];
  logic [ WIDTH-1:0] ram_rdata       [BANKS];
  logic              engine_write_go;

  logic              active_bank_s1;
  logic              active_bank_s2;
  logic              axi_bank_s1;
  logic              axi_bank_s2;

  // A write that meets the swap of its table is dropped, because its bank turns active at the
  // same edge. Owners never write while a swap of their table is pending, so this is a guard.
  assign engine_write_go = engine_write_valid && !swap_take;

  // Grant each bank to one requester, the datapath first
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_active[bank] = active_bank == 1'(bank);

    assign datapath_ce[bank] = datapath_read && bank_active[bank];
    assign engine_read_ce[bank] = engine_read_valid && bank_active[bank] && !datapath_read;
    assign engine_write_ce[bank] = engine_write_go && !bank_active[bank];

    always_comb begin
      axi_ce[bank] = 1'b0;
      if (axi_valid && (axi_bank == 1'(bank))) begin
        if (bank_active[bank]) begin
          axi_ce[bank] = !axi_write && !datapath_read && !engine_read_valid;
        end else begin
          axi_ce[bank] = !engine_write_go && !(axi_write && swap_take);
        end
      end
    end

    assign ram_ce[bank] = datapath_ce[bank] || engine_read_ce[bank] || engine_write_ce[bank] ||
        axi_ce[bank];
    assign ram_we[bank] = engine_write_ce[bank] || (axi_ce[bank] && axi_write);

    // Select address and data
    always_comb begin
      if (bank_active[bank]) begin
        if (datapath_read) begin
          ram_addr[bank] = datapath_addr;
        end else if (engine_read_valid) begin
          ram_addr[bank] = engine_read_addr;
        end else begin
          ram_addr[bank] = axi_addr;
        end
      end else if (engine_write_go) begin
        ram_addr[bank] = engine_write_addr;
      end else begin
        ram_addr[bank] = axi_addr;
      end
    end

    assign ram_wdata[bank] = engine_write_ce[bank] ? engine_write_data : axi_wdata;

    vhc_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (ram_ce[bank]),
        .we   (ram_we[bank]),
        .addr (ram_addr[bank]),
        .wdata(ram_wdata[bank]),
        .rdata(ram_rdata[bank])
    );
  end

  assign engine_read_ready = !datapath_read;
  assign axi_ready = |axi_ce;

  // Follow the bank of each read to its data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank_s1 <= 1'b0;
      active_bank_s2 <= 1'b0;
      axi_bank_s1    <= 1'b0;
      axi_bank_s2    <= 1'b0;
    end else begin
      active_bank_s1 <= active_bank;
      active_bank_s2 <= active_bank_s1;
      axi_bank_s1    <= axi_bank;
      axi_bank_s2    <= axi_bank_s1;
    end
  end

  // Multiplex registered RAM outputs
  assign active_rdata = ram_rdata[active_bank_s2];
  assign axi_rdata = ram_rdata[axi_bank_s2];

endmodule
