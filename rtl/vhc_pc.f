rtl/vhc_pc_pkg.sv
rtl/vhc_rst_sync.sv
rtl/vhc_ram_1r1w.sv
rtl/vhc_crc32.sv
rtl/vhc_pc_frame.sv
rtl/vhc_pc_predict.sv
rtl/vhc_pc_select_cost.sv
rtl/vhc_pc_select_ring.sv
rtl/vhc_pc_select.sv
rtl/vhc_pc_code.sv
rtl/vhc_pc_pack.sv
rtl/vhc_pc_egress.sv
rtl/vhc_apb_port.sv
rtl/vhc_event_counters.sv
rtl/vhc_pc_ctrl.sv
rtl/vhc_pc_top.sv
