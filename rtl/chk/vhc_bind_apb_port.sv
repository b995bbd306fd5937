// Bind the APB4 register port checker

bind vhc_apb_port vhc_apb_port_chk #(
    .ADDR_W(ADDR_W),
    .DATA_W(DATA_W)
) u_vhc_apb_port_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .psel                (psel),
    .penable             (penable),
    .pwrite              (pwrite),
    .paddr               (paddr),
    .pwdata              (pwdata),
    .pstrb               (pstrb),
    .prdata              (prdata),
    .pready              (pready),
    .pslverr             (pslverr),
    .request_valid       (request_valid),
    .request_addr        (request_addr),
    .request_write_accept(request_write_accept),
    .request_read_data   (request_read_data),
    .request_error       (request_error),
    .request_wait        (request_wait),
    .response_valid      (response_valid),
    .response_read_data  (response_read_data),
    .response_error      (response_error),
    .write_valid         (write_valid),
    .write_addr          (write_addr),
    .write_data          (write_data),
    .read_held           (read_held_q)
);
