rtl/nbl_pkg.sv
rtl/nbl_ram_1p.sv
rtl/nbl_ram_2p.sv
rtl/nbl_sync_reset.sv
rtl/nbl_fifo.sv
rtl/nbl_recover.sv
rtl/nbl_dma_align.sv
rtl/nbl_dma_arb.sv
rtl/nbl_dma_issue.sv
rtl/nbl_dma_burst.sv
rtl/nbl_dma_rd_client.sv
rtl/nbl_dma_rd.sv
rtl/nbl_dma_wr_client.sv
rtl/nbl_dma_wr.sv
rtl/nbl_dma.sv
rtl/nbl_perm_count.sv
rtl/nbl_perm_rotate.sv
rtl/nbl_perm_mul.sv
rtl/nbl_perm.sv
rtl/nbl_app.sv
rtl/nbl_host_regs.sv
rtl/nbl_host_fetch.sv
rtl/nbl_host_jobs.sv
rtl/nbl_host_slots.sv
rtl/nbl_host_table.sv
rtl/nbl_host.sv
rtl/nbl_basis.sv
rtl/nbl_cnu_extract.sv
rtl/nbl_cnu_trellis.sv
rtl/nbl_cnu.sv
rtl/nbl_geom.sv
rtl/nbl_beat_pack.sv
rtl/nbl_ratemat.sv
rtl/nbl_symllr.sv
rtl/nbl_enc_walk.sv
rtl/nbl_enc_mac.sv
rtl/nbl_enc.sv
rtl/nbl_out.sv
rtl/nbl_top.sv
rtl/nbl_vnu_lowest.sv
rtl/nbl_vnu_count.sv
rtl/nbl_vnu_prefix.sv
rtl/nbl_vnu_min.sv
rtl/nbl_vnu_first.sv
rtl/nbl_vnu_winners.sv
rtl/nbl_vec_unpack.sv
rtl/nbl_vec_pack.sv
rtl/nbl_rsel.sv
rtl/nbl_vnu_front.sv
rtl/nbl_vnu.sv
rtl/nbl_code_walk.sv
rtl/nbl_code.sv
rtl/nbl_ctrl_lock.sv
rtl/nbl_ctrl_write.sv
rtl/nbl_ctrl_out.sv
rtl/nbl_ctrl_issue.sv
rtl/nbl_ctrl_verdict.sv
rtl/nbl_ctrl.sv
rtl/nbl_core.sv
