// Table bank pair checker

module vhc_table_bank_chk #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 24,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              active_bank,
    input logic              swap_take,
    input logic              datapath_read,
    input logic [ADDR_W-1:0] datapath_addr,
    input logic              engine_read_valid,
    input logic [ADDR_W-1:0] engine_read_addr,
    input logic              engine_read_ready,
    input logic              engine_write_valid,
    input logic [ADDR_W-1:0] engine_write_addr,
    input logic [ WIDTH-1:0] engine_write_data,
    input logic              axi_valid,
    input logic              axi_write,
    input logic              axi_bank,
    input logic [ADDR_W-1:0] axi_addr,
    input logic              axi_ready,
    input logic [       1:0] datapath_ce,
    input logic [       1:0] engine_read_ce,
    input logic [       1:0] engine_write_ce,
    input logic [       1:0] axi_ce,
    input logic [       1:0] ram_ce,
    input logic [       1:0] ram_we,
    input logic [ADDR_W-1:0] ram_addr          [2],
    input logic [ WIDTH-1:0] ram_wdata         [2]
);

  // Arm after the first reset
  logic reset_armed;
  logic reset_seen;
  logic checks_off;

  initial reset_armed = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_armed <= 1'b1;
      reset_seen  <= reset_armed;
    end
  end

  assign checks_off = !rst_n || !reset_seen;

  // Roles known out of reset
  roles_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {active_bank, swap_take, datapath_read, engine_read_valid, engine_write_valid, axi_valid}
  ));

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    // An active bank is never written, nor one that turns active at this edge
    active_bank_not_written :
    assert property (@(posedge clk) disable iff (checks_off)
        ram_we[bank] |-> (active_bank != 1'(bank)) && !swap_take);

    // The datapath has its memory to itself
    datapath_alone :
    assert property (@(posedge clk) disable iff (checks_off)
        datapath_ce[bank] |-> !engine_read_ce[bank] && !engine_write_ce[bank] && !axi_ce[bank]);

    one_requester :
    assert property (@(posedge clk) disable iff (checks_off) $onehot0(
        {datapath_ce[bank], engine_read_ce[bank], engine_write_ce[bank], axi_ce[bank]}
    ));

    // Every enable comes from a requester
    enable_from_requester :
    assert property (@(posedge clk) disable iff (checks_off)
        ram_ce[bank] == (datapath_ce[bank] || engine_read_ce[bank] || engine_write_ce[bank] ||
                         axi_ce[bank]));

    write_needs_enable :
    assert property (@(posedge clk) disable iff (checks_off) ram_we[bank] |-> ram_ce[bank]);

    // Reads go to the active bank except AXI reads
    engine_read_active :
    assert property (@(posedge clk) disable iff (checks_off)
        engine_read_ce[bank] |-> active_bank == 1'(bank));

    datapath_read_active :
    assert property (@(posedge clk) disable iff (checks_off)
        datapath_ce[bank] |-> active_bank == 1'(bank));
  end

  // The datapath read is never delayed
  datapath_served :
  assert property (@(posedge clk) disable iff (checks_off)
      datapath_read |-> ram_ce[active_bank] && !ram_we[active_bank] &&
      (ram_addr[active_bank] == datapath_addr));

  // A granted engine read reaches the active bank at its address
  engine_read_served :
  assert property (@(posedge clk) disable iff (checks_off)
      engine_read_valid && engine_read_ready |->
      engine_read_ce[active_bank] && (ram_addr[active_bank] == engine_read_addr));

  engine_read_ready_rule :
  assert property (@(posedge clk) disable iff (checks_off) engine_read_ready == !datapath_read);

  // An owner write lands in the shadow at once unless its table swaps in this cycle
  engine_write_served :
  assert property (@(posedge clk) disable iff (checks_off)
      engine_write_valid && !swap_take |->
      ram_we[!active_bank] && (ram_addr[!active_bank] == engine_write_addr) &&
      (ram_wdata[!active_bank] == engine_write_data));

  // AXI grants
  axi_write_to_shadow :
  assert property (@(posedge clk) disable iff (checks_off)
      axi_valid && axi_ready && axi_write |-> axi_bank != active_bank);

  axi_grant_reaches_bank :
  assert property (@(posedge clk) disable iff (checks_off)
      axi_valid && axi_ready |->
      axi_ce[axi_bank] && (ram_we[axi_bank] == axi_write) && (ram_addr[axi_bank] == axi_addr));

  axi_ready_only_when_asked :
  assert property (@(posedge clk) disable iff (checks_off) axi_ready |-> axi_valid);

  // An AXI read of the shadow waits only for an owner write
  axi_shadow_read_at_once :
  assert property (@(posedge clk) disable iff (checks_off)
      axi_valid && !axi_write && (axi_bank != active_bank) && !engine_write_valid |-> axi_ready);

endmodule
