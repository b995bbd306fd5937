rtl/chk/vhc_ram_sp_chk.sv
rtl/chk/vhc_ram_1r1w_chk.sv
rtl/chk/vhc_fifo_chk.sv
rtl/chk/vhc_bind_common.sv
rtl/chk/vhc_pcd_stencil_chk.sv
rtl/chk/vhc_pcd_stencil_cover.sv
rtl/chk/vhc_pcd_bind_stencil.sv
rtl/chk/vhc_pcd_ingest_chk.sv
rtl/chk/vhc_pcd_egress_chk.sv
rtl/chk/vhc_pcd_bind_ingest.sv
rtl/chk/vhc_pcd_bind_egress.sv
rtl/chk/vhc_apb_port_chk.sv
rtl/chk/vhc_event_counters_chk.sv
rtl/chk/vhc_pcd_ctrl_chk.sv
rtl/chk/vhc_bind_apb_port.sv
rtl/chk/vhc_bind_event_counters.sv
rtl/chk/vhc_pcd_bind_ctrl.sv
rtl/chk/vhc_pcd_matrix_chk.sv
rtl/chk/vhc_pcd_bind_matrix.sv
rtl/chk/vhc_pcd_table_chk.sv
rtl/chk/vhc_pcd_bind_table.sv
rtl/chk/vhc_pcd_pileup_chk.sv
rtl/chk/vhc_pcd_repair_chk.sv
rtl/chk/vhc_pcd_bind_pileup.sv
rtl/chk/vhc_pcd_bind_repair.sv
rtl/chk/vhc_pcd_repair_proof_chk.sv
rtl/chk/vhc_pcd_bind_repair_proof.sv
rtl/chk/vhc_pcd_stencil_proof_chk.sv
rtl/chk/vhc_pcd_bind_stencil_proof.sv
rtl/chk/vhc_pcd_egress_proof_chk.sv
rtl/chk/vhc_pcd_bind_egress_proof.sv
rtl/chk/vhc_pcd_table_proof_chk.sv
rtl/chk/vhc_pcd_bind_table_proof.sv
rtl/chk/vhc_pcd_credit_proof_chk.sv
rtl/chk/vhc_pcd_bind_credit_proof.sv
