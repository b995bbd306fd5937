rtl/vhc_pkg.sv
rtl/vhc_rst_sync.sv
rtl/vhc_ram_sp.sv
rtl/vhc_ram_1r1w.sv
rtl/vhc_fifo.sv
rtl/vhc_mul2.sv
rtl/vhc_crc32.sv
rtl/vhc_ingest_stuck.sv
rtl/vhc_ingest.sv
rtl/vhc_table_bank.sv
rtl/vhc_table_axi.sv
rtl/vhc_table_mgr.sv
rtl/vhc_correct.sv
rtl/vhc_egress.sv
rtl/vhc_badchan.sv
rtl/vhc_recip_seed.sv
rtl/vhc_recip.sv
rtl/vhc_accum.sv
rtl/vhc_capture_ctrl.sv
rtl/vhc_dark_capture.sv
rtl/vhc_flat_capture.sv
rtl/vhc_capture.sv
rtl/vhc_apb_port.sv
rtl/vhc_event_counters.sv
rtl/vhc_ctrl.sv
rtl/vhc_tracker_update.sv
rtl/vhc_tracker.sv
rtl/vhc_top.sv
rtl/vhc_se.sv
