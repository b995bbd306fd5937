rtl/chk/vhc_ram_1r1w_chk.sv
rtl/chk/vhc_apb_port_chk.sv
rtl/chk/vhc_event_counters_chk.sv
rtl/chk/vhc_pc_frame_chk.sv
rtl/chk/vhc_pc_predict_chk.sv
rtl/chk/vhc_pc_code_chk.sv
rtl/chk/vhc_pc_pack_chk.sv
rtl/chk/vhc_pc_select_chk.sv
rtl/chk/vhc_pc_egress_chk.sv
rtl/chk/vhc_pc_ctrl_chk.sv
rtl/chk/vhc_pc_top_chk.sv
rtl/chk/vhc_pc_cover_code.sv
rtl/chk/vhc_pc_cover_frame.sv
rtl/chk/vhc_pc_bind_common.sv
rtl/chk/vhc_bind_apb_port.sv
rtl/chk/vhc_bind_event_counters.sv
rtl/chk/vhc_pc_bind_frame.sv
rtl/chk/vhc_pc_bind_predict.sv
rtl/chk/vhc_pc_bind_code.sv
rtl/chk/vhc_pc_bind_pack.sv
rtl/chk/vhc_pc_bind_select.sv
rtl/chk/vhc_pc_bind_egress.sv
rtl/chk/vhc_pc_bind_ctrl.sv
rtl/chk/vhc_pc_bind_top.sv
rtl/chk/vhc_pc_bind_cover.sv
rtl/chk/vhc_pc_egress_proof_chk.sv
rtl/chk/vhc_pc_credit_proof_chk.sv
rtl/chk/vhc_pc_pack_proof_chk.sv
rtl/chk/vhc_pc_select_choice_proof_chk.sv
rtl/chk/vhc_pc_bind_egress_proof.sv
rtl/chk/vhc_pc_bind_pack_proof.sv
rtl/chk/vhc_pc_bind_select_choice_proof.sv
rtl/chk/vhc_pc_select_ring_proof_chk.sv
rtl/chk/vhc_pc_bind_select_ring_proof.sv
