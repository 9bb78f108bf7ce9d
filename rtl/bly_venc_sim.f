-f rtl/bly_venc.f
rtl/ctrl/bly_ctrl_checker.sv
rtl/ctrl/bly_frame_ctx_checker.sv
rtl/decide/bly_decide_checker.sv
rtl/decide/bly_decide_trellis_checker.sv
rtl/ec/bly_ec_coder_checker.sv
rtl/ec/bly_ec_front_checker.sv
rtl/ec/bly_ec_packer_checker.sv
rtl/input/bly_input_checker.sv
rtl/mem/bly_plane_ram_checker.sv
rtl/nbr/bly_line_store_checker.sv
rtl/pred/bly_mip_table_checker.sv
rtl/pred/bly_pred_checker.sv
rtl/recon/bly_recon_checker.sv
rtl/recon/bly_recon_frow4_checker.sv
rtl/quant/bly_trellis_checker.sv
rtl/quant/bly_trellis_step_checker.sv
rtl/recon/bly_recon_trellis4_checker.sv
rtl/recon/bly_recon_trellis_tu_checker.sv
rtl/recon/bly_recon_tu_checker.sv
rtl/sched/bly_rate_ctrl_checker.sv
rtl/sched/bly_seq_checker.sv
rtl/sched/bly_slice_buffer_checker.sv
rtl/sched/bly_slot_sched_checker.sv
rtl/search/bly_search_checker.sv
rtl/search/bly_search_lane_checker.sv
rtl/search/bly_search_lists_checker.sv
rtl/xform/bly_xform_checker.sv
rtl/xform/bly_mts_former_checker.sv
