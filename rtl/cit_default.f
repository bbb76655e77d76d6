rtl/cit_pkg.sv
rtl/cit_fp_pkg.sv
rtl/cit_tables_pkg.sv
rtl/cit_dma_pkg.sv
rtl/cit_sas_pkg.sv
rtl/cit_stmu_pkg.sv
rtl/cit_kvq_pkg.sv
rtl/cit_cmd.sv
rtl/cit_cmd_regs.sv
rtl/cit_cmd_ring.sv
rtl/cit_cmd_track.sv
rtl/cit_cmd_abort.sv
rtl/cit_core.sv
rtl/cit_dma.sv
rtl/cit_dma_agen.sv
rtl/cit_dma_freelist.sv
rtl/cit_dma_rd.sv
rtl/cit_dma_wr.sv
rtl/cit_fifo.sv
rtl/cit_fifo_ram.sv
rtl/cit_fmcu.sv
rtl/cit_fmcu_dpu.sv
rtl/cit_fmcu_mid.sv
rtl/cit_fp32_add.sv
rtl/cit_fp32_mul.sv
rtl/cit_gbuf.sv
rtl/cit_gbuf_bank.sv
rtl/cit_gbuf_slots.sv
rtl/cit_gbuf_xbar.sv
rtl/cit_kvq.sv
rtl/cit_kvq_land.sv
rtl/cit_kvq_lane.sv
rtl/cit_kvq_match.sv
rtl/cit_kvq_pack.sv
rtl/cit_kvq_quant.sv
rtl/cit_kvq_read.sv
rtl/cit_kvq_rotate.sv
rtl/cit_kvq_rotate_cross.sv
rtl/cit_kvq_rotate_round.sv
rtl/cit_kvq_rowmax.sv
rtl/cit_kvq_scale.sv
rtl/cit_kvq_turn.sv
rtl/cit_kvq_vmid.sv
rtl/cit_kvq_vscale.sv
rtl/cit_kvq_wordq.sv
rtl/cit_kvq_work.sv
rtl/cit_kvq_write.sv
rtl/cit_pair_bank.sv
rtl/cit_post.sv
rtl/cit_post_out.sv
rtl/cit_post_quant.sv
rtl/cit_post_recip.sv
rtl/cit_post_scale.sv
rtl/cit_post_walk.sv
rtl/cit_pquant.sv
rtl/cit_ram_1r1w.sv
rtl/cit_ram_sp.sv
rtl/cit_recip.sv
rtl/cit_reset_sync.sv
rtl/cit_rfu.sv
rtl/cit_rfu_rescale.sv
rtl/cit_rfu_rfe.sv
rtl/cit_rfu_rowsum.sv
rtl/cit_rfu_scores.sv
rtl/cit_sas.sv
rtl/cit_sas_acc.sv
rtl/cit_sas_dispatch.sv
rtl/cit_sas_flow.sv
rtl/cit_sas_intake.sv
rtl/cit_sas_issue.sv
rtl/cit_sas_kvbuf.sv
rtl/cit_sas_pbuf.sv
rtl/cit_sas_qbuf.sv
rtl/cit_stmu.sv
rtl/cit_stmu_agen.sv
rtl/cit_stmu_issue.sv
rtl/cit_stmu_post.sv
rtl/cit_stmu_resid.sv
rtl/cit_stmu_trav.sv
rtl/cit_stmu_wtrav.sv
rtl/cit_top.sv
