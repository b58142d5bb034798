// Shared definitions
rtl/gmd_pkg.sv
rtl/units/gmd_job_pkg.sv
rtl/units/inverter/gmd_ldl_pkg.sv
rtl/units/drsd/gmd_drsd_pkg.sv
rtl/units/inverter/gmd_inv_pkg.sv
rtl/if/gmd_pre_ctrl_if.sv
rtl/if/gmd_row_if.sv
rtl/if/gmd_gram_if.sv
rtl/if/gmd_ldl_if.sv
rtl/if/gmd_state_wr_if.sv
rtl/if/gmd_bank_if.sv
rtl/if/gmd_det_ctrl_if.sv
rtl/if/gmd_state_rd_if.sv
rtl/if/gmd_det_if.sv
rtl/if/gmd_est_if.sv
rtl/if/gmd_soft_if.sv
rtl/if/gmd_llr_if.sv
rtl/if/gmd_credit_if.sv
rtl/if/gmd_cmpl_if.sv
rtl/if/gmd_order_if.sv
rtl/if/gmd_chol_if.sv
rtl/if/gmd_rot_if.sv
rtl/if/gmd_cand_if.sv
rtl/if/gmd_metric_if.sv
// Platform macro models, left out of synthesis
rtl/lib/macros/fakeram7_128x64.sv
rtl/lib/macros/fakeram7_2048x39.sv
rtl/lib/macros/fakeram7_256x256.sv
rtl/lib/macros/fakeram7_256x32.sv
rtl/lib/macros/fakeram7_256x34.sv
rtl/lib/macros/fakeram7_64x21.sv
rtl/lib/macros/fakeram7_64x25.sv
rtl/lib/macros/fakeram7_64x256.sv
rtl/lib/macros/fakeram7_64x28.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
// Library
rtl/lib/gmd_ram_pkg.sv
rtl/lib/gmd_ram_1p_macro.sv
rtl/lib/gmd_ram_1r1w_macro.sv
rtl/lib/gmd_ram_1p.sv
rtl/lib/gmd_ram_1r1w.sv
rtl/lib/gmd_fifo.sv
// Units
rtl/units/gmd_apb_regs.sv
rtl/units/gmd_chan_ingest.sv
rtl/units/gmd_chan_whiten.sv
rtl/units/gmd_demap_axis.sv
rtl/units/gmd_demap_stream.sv
rtl/units/gmd_demapper.sv
rtl/units/gmd_det_prior.sv
rtl/units/gmd_det_seq.sv
rtl/units/gmd_gram_array.sv
rtl/units/gmd_job_banks.sv
rtl/units/gmd_job_chains.sv
rtl/units/gmd_job_ctrl.sv
rtl/units/gmd_job_desc_queue.sv
rtl/units/gmd_job_order.sv
rtl/units/gmd_lindet_round.sv
rtl/units/gmd_lindet_sinr.sv
rtl/units/gmd_linear_det.sv
rtl/units/gmd_llr_assembler.sv
rtl/units/gmd_rsqrt.sv
rtl/units/gmd_rsqrt_seed.sv
rtl/units/gmd_soft_sym_tables.sv
rtl/units/gmd_soft_step.sv
rtl/units/gmd_soft_axis.sv
rtl/units/gmd_soft_sym.sv
rtl/units/gmd_state_mem.sv
rtl/units/inverter/gmd_cmat_add.sv
rtl/units/inverter/gmd_cmat_mul.sv
rtl/units/inverter/gmd_cmat_norm.sv
rtl/units/inverter/gmd_inv_block.sv
rtl/units/inverter/gmd_inv_cpl.sv
rtl/units/inverter/gmd_inv_front.sv
rtl/units/inverter/gmd_inv_gnoise.sv
rtl/units/inverter/gmd_inv_gnorm.sv
rtl/units/inverter/gmd_inv_hline.sv
rtl/units/inverter/gmd_inv_mdelay.sv
rtl/units/inverter/gmd_inv_pack.sv
rtl/units/inverter/gmd_inv_post.sv
rtl/units/inverter/gmd_inv_single.sv
rtl/units/inverter/gmd_inv_stages.sv
rtl/units/inverter/gmd_inv_drsd_pack.sv
rtl/units/inverter/gmd_inverter.sv
rtl/units/inverter/gmd_ldl_cdot.sv
rtl/units/inverter/gmd_ldl_cmul.sv
rtl/units/inverter/gmd_ldl_core.sv
rtl/units/inverter/gmd_ldl_delay.sv
rtl/units/inverter/gmd_ldl_elim.sv
rtl/units/inverter/gmd_ldl_mul.sv
rtl/units/inverter/gmd_ldl_pivot.sv
rtl/units/inverter/gmd_ldl_row.sv
rtl/units/inverter/gmd_ldl_scale.sv
rtl/units/inverter/gmd_ldl_solve.sv
rtl/units/inverter/gmd_ldl_vdv.sv
rtl/units/inverter/gmd_recip.sv
rtl/units/inverter/gmd_recip_iter.sv
rtl/units/inverter/gmd_sort_net.sv
// DRSD
rtl/units/drsd/gmd_drsd_front_mf.sv
rtl/units/drsd/gmd_drsd_front_rot.sv
rtl/units/drsd/gmd_drsd_front.sv
rtl/units/drsd/gmd_cand_gen_axis.sv
rtl/units/drsd/gmd_cand_gen_member.sv
rtl/units/drsd/gmd_cand_pair_shape.sv
rtl/units/drsd/gmd_cand_pair_near.sv
rtl/units/drsd/gmd_cand_pair_counter.sv
rtl/units/drsd/gmd_cand_pair_est.sv
rtl/units/drsd/gmd_cand_pair.sv
rtl/units/drsd/gmd_cand_gen.sv
rtl/units/drsd/gmd_perm_chol_pkg.sv
rtl/units/drsd/gmd_perm_chol_layer.sv
rtl/units/drsd/gmd_perm_chol_exp.sv
rtl/units/drsd/gmd_perm_chol.sv
rtl/units/drsd/gmd_sic_pkg.sv
rtl/units/drsd/gmd_sic_layer.sv
rtl/units/drsd/gmd_sic_lane.sv
rtl/units/drsd/gmd_sic_coef.sv
rtl/units/drsd/gmd_sic_array.sv
rtl/units/drsd/gmd_min_tracker_tree.sv
rtl/units/drsd/gmd_min_tracker.sv
// Top
rtl/gmd_top.sv
