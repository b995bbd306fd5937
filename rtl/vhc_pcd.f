rtl/vhc_pcd_pkg.sv
rtl/vhc_rst_sync.sv
rtl/vhc_ram_sp.sv
rtl/vhc_ram_1r1w.sv
rtl/vhc_fifo.sv
rtl/vhc_mul2.sv
rtl/vhc_crc32.sv
rtl/vhc_pcd_ingest.sv
rtl/vhc_pcd_pileup.sv
rtl/vhc_pcd_repair.sv
rtl/vhc_pcd_stencil_pkg.sv
rtl/vhc_pcd_stencil_window.sv
rtl/vhc_pcd_stencil_frame_queue.sv
rtl/vhc_pcd_stencil.sv
rtl/vhc_pcd_matrix_row.sv
rtl/vhc_pcd_matrix.sv
rtl/vhc_pcd_egress.sv
rtl/vhc_pcd_table_port.sv
rtl/vhc_pcd_table.sv
rtl/vhc_apb_port.sv
rtl/vhc_event_counters.sv
rtl/vhc_pcd_ctrl.sv
rtl/vhc_pcd_top.sv
