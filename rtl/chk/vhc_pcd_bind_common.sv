// Bind common checkers of the photon-counting engine

bind vhc_ram_sp vhc_ram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_vhc_ram_sp_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .ce   (ce),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);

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

bind vhc_fifo vhc_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_vhc_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
