rtl/nbl_pkg.sv
rtl/nbl_ram_1p.sv
rtl/nbl_ram_2p.sv
rtl/nbl_sync_reset.sv
rtl/nbl_fifo.sv
rtl/nbl_host_regs.sv
rtl/nbl_host_fetch.sv
rtl/nbl_host_jobs.sv
rtl/nbl_host_slots.sv
rtl/nbl_host.sv
rtl/nbl_perm_count.sv
rtl/nbl_perm_rotate.sv
rtl/nbl_perm_mul.sv
rtl/nbl_perm.sv
rtl/nbl_app.sv
rtl/nbl_recover.sv
rtl/nbl_basis.sv
rtl/nbl_cnu_extract.sv
rtl/nbl_cnu_trellis.sv
rtl/nbl_cnu.sv
rtl/nbl_dma_align.sv
rtl/nbl_dma_arb.sv
rtl/nbl_dma_rd_client.sv
rtl/nbl_dma_rd.sv
rtl/nbl_dma_wr_client.sv
rtl/nbl_dma_wr.sv
rtl/nbl_dma.sv
