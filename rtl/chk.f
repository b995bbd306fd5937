rtl/chk/vhc_accum_chk.sv
rtl/chk/vhc_apb_port_chk.sv
rtl/chk/vhc_badchan_chk.sv
rtl/chk/vhc_capture_chk.sv
rtl/chk/vhc_correct_chk.sv
rtl/chk/vhc_ctrl_chk.sv
rtl/chk/vhc_egress_chk.sv
rtl/chk/vhc_event_counters_chk.sv
rtl/chk/vhc_fifo_chk.sv
rtl/chk/vhc_flat_capture_chk.sv
rtl/chk/vhc_ingest_chk.sv
rtl/chk/vhc_ingest_stuck_chk.sv
rtl/chk/vhc_ram_1r1w_chk.sv
rtl/chk/vhc_ram_sp_chk.sv
rtl/chk/vhc_recip_chk.sv
rtl/chk/vhc_table_axi_chk.sv
rtl/chk/vhc_table_bank_chk.sv
rtl/chk/vhc_table_mgr_chk.sv
rtl/chk/vhc_tracker_chk.sv
rtl/chk/vhc_cover_badchan.sv
rtl/chk/vhc_cover_capture.sv
rtl/chk/vhc_cover_ctrl.sv
rtl/chk/vhc_cover_flat.sv
rtl/chk/vhc_cover_tables.sv
rtl/chk/vhc_bind_accum.sv
rtl/chk/vhc_bind_apb_port.sv
rtl/chk/vhc_bind_badchan.sv
rtl/chk/vhc_bind_capture.sv
rtl/chk/vhc_bind_common.sv
rtl/chk/vhc_bind_correct.sv
rtl/chk/vhc_bind_cover.sv
rtl/chk/vhc_bind_ctrl.sv
rtl/chk/vhc_bind_egress.sv
rtl/chk/vhc_bind_event_counters.sv
rtl/chk/vhc_bind_flat_capture.sv
rtl/chk/vhc_bind_ingest.sv
rtl/chk/vhc_bind_recip.sv
rtl/chk/vhc_bind_table_mgr.sv
rtl/chk/vhc_bind_tracker.sv
