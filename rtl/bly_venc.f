rtl/bly_pkg.sv
rtl/ctrl/bly_ctrl_pkg.sv
rtl/mem/bly_mem_pkg.sv
rtl/xform/bly_xform_pkg.sv
rtl/xform/bly_tools_pkg.sv
rtl/ec/bly_ec_tables_pkg.sv
rtl/quant/bly_trellis_pkg.sv
rtl/ec/bly_ec_pkg.sv
rtl/ec/bly_ec_bin_pkg.sv
rtl/search/bly_search_pkg.sv
rtl/decide/bly_decide_pkg.sv
rtl/recon/bly_recon_pkg.sv
rtl/ctrl/bly_cfg_check.sv
rtl/ctrl/bly_frame_ctx.sv
rtl/ctrl/bly_reg_file.sv
rtl/ctrl/bly_reset_sync.sv
rtl/decide/bly_cand_buffer.sv
rtl/decide/bly_decide_cost.sv
rtl/decide/bly_decide_distortion.sv
rtl/decide/bly_decide_predict.sv
rtl/decide/bly_decide_rate.sv
rtl/decide/bly_decide_residual.sv
rtl/decide/bly_decide_stage.sv
rtl/decide/bly_decide_trellis.sv
rtl/decide/bly_decision_buffer.sv
rtl/ec/bly_ec_binarizer.sv
rtl/ec/bly_ec_bin_output.sv
rtl/ec/bly_ec_coder.sv
rtl/ec/bly_ec_coef_buf.sv
rtl/ec/bly_ec_commit.sv
rtl/ec/bly_ec_ctx_store.sv
rtl/ec/bly_ec_cu_syntax.sv
rtl/ec/bly_ec_front.sv
rtl/ec/bly_ec_group_bins.sv
rtl/ec/bly_ec_group_prep.sv
rtl/ec/bly_ec_grouper.sv
rtl/ec/bly_ec_packer.sv
rtl/ec/bly_ec_sequencer.sv
rtl/ec/bly_ec_tu_head.sv
rtl/ec/bly_ec_tu_setup.sv
rtl/input/bly_fetch.sv
rtl/input/bly_input.sv
rtl/input/bly_input_frame.sv
rtl/input/bly_input_sof.sv
rtl/input/bly_line_sink.sv
rtl/input/bly_row_buffer.sv
rtl/mem/bly_sram_1r1w.sv
rtl/mem/bly_sram_1r1w_macro.sv
rtl/mem/bly_sram_sp.sv
rtl/mem/bly_sram_sp_macro.sv
rtl/mem/bly_plane_ram.sv
rtl/mem/bly_wide_plane_ram.sv
rtl/mem/bly_ctu_copy.sv
rtl/mem/model/bly_macro_rf_model.sv
rtl/mem/model/bly_macro_sp_model.sv
rtl/mem/model/fakeram7_128x64.sv
rtl/mem/model/fakeram7_2048x39.sv
rtl/mem/model/fakeram7_256x256.sv
rtl/mem/model/fakeram7_256x32.sv
rtl/mem/model/fakeram7_64x256.sv
rtl/mem/model/fakeram_256x128.sv
rtl/mem/model/fakeram_256x64.sv
rtl/mem/model/fakeram_512x8.sv
rtl/mem/model/fakeregfile_128x64.sv
rtl/mem/model/fakeregfile_32x46.sv
rtl/mem/model/fakeregfile_64x64.sv
rtl/nbr/bly_line_store.sv
rtl/pred/bly_mip.sv
rtl/pred/bly_mip_table.sv
rtl/pred/bly_search_mip.sv
rtl/pred/bly_pred.sv
rtl/pred/bly_ref_gather.sv
rtl/quant/bly_dequant.sv
rtl/quant/bly_quant.sv
rtl/quant/bly_trellis_branch.sv
rtl/quant/bly_trellis_engine.sv
rtl/quant/bly_trellis_quad_step.sv
rtl/quant/bly_trellis_rates.sv
rtl/quant/bly_trellis_step.sv
rtl/recon/bly_recon_chroma.sv
rtl/recon/bly_recon_engine.sv
rtl/recon/bly_recon_fallback.sv
rtl/recon/bly_recon_frow4.sv
rtl/recon/bly_recon_level_rows.sv
rtl/recon/bly_recon_loop4.sv
rtl/recon/bly_recon_luma.sv
rtl/recon/bly_recon_pred4.sv
rtl/recon/bly_recon_prep4.sv
rtl/recon/bly_recon_rates.sv
rtl/recon/bly_recon_stage.sv
rtl/recon/bly_recon_trellis4.sv
rtl/recon/bly_recon_trellis_group.sv
rtl/recon/bly_recon_trellis_tu.sv
rtl/recon/bly_recon_tu.sv
rtl/recon/bly_recon_xform4.sv
rtl/sched/bly_rate_ctrl.sv
rtl/sched/bly_seq.sv
rtl/sched/bly_seq_slot.sv
rtl/sched/bly_slice_buffer.sv
rtl/sched/bly_slot_sched.sv
rtl/search/bly_block_pred.sv
rtl/search/bly_satd.sv
rtl/search/bly_search_lane.sv
rtl/search/bly_search_lists.sv
rtl/search/bly_search_mip_cost.sv
rtl/search/bly_search_copy.sv
rtl/search/bly_search_stage.sv
rtl/xform/bly_fwd_xform.sv
rtl/xform/bly_inv_xform.sv
rtl/xform/bly_inv_xform4.sv
rtl/xform/bly_mts_former.sv
rtl/xform/bly_mts_former4.sv
rtl/xform/bly_mts_group_store.sv
rtl/xform/bly_mts_select.sv
rtl/xform/bly_xform_transpose.sv
rtl/xform/bly_xform_delay.sv
rtl/xform/bly_xform_framer.sv
rtl/xform/bly_xform_rows.sv
rtl/xform/bly_xform_sines.sv
rtl/xform/bly_xform_tree.sv
rtl/bly_venc_top.sv
