// Bind common checkers of the compressor

bind vhc_ram_1r1w vhc_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_vhc_ram_1r1w_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .re   (re),
    .raddr(raddr),
    .we   (we),
    .waddr(waddr),
    .wdata(wdata)
);
