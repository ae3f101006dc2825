[tasks]
bmc_read
bmc_write
cover

[options]
bmc_read: mode bmc
bmc_read: depth 20
bmc_write: mode bmc
bmc_write: depth 22
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
bmc_read: read_slang -G WRITES=0 -D SYNTHESIS -D FORMAL -I rtl rtl/nbl_pkg.sv rtl/nbl_fifo.sv rtl/nbl_dma_align.sv rtl/nbl_dma_arb.sv rtl/nbl_dma_issue.sv rtl/nbl_dma_burst.sv rtl/nbl_dma_rd_client.sv rtl/nbl_dma_rd.sv rtl/nbl_dma_wr_client.sv rtl/nbl_dma_wr.sv rtl/nbl_dma.sv nbl_dma_fv.sv --top nbl_dma_fv
bmc_write: read_slang -G READS=0 -D SYNTHESIS -D FORMAL -I rtl rtl/nbl_pkg.sv rtl/nbl_fifo.sv rtl/nbl_dma_align.sv rtl/nbl_dma_arb.sv rtl/nbl_dma_issue.sv rtl/nbl_dma_burst.sv rtl/nbl_dma_rd_client.sv rtl/nbl_dma_rd.sv rtl/nbl_dma_wr_client.sv rtl/nbl_dma_wr.sv rtl/nbl_dma.sv nbl_dma_fv.sv --top nbl_dma_fv
cover: read_slang -D SYNTHESIS -D FORMAL -I rtl rtl/nbl_pkg.sv rtl/nbl_fifo.sv rtl/nbl_dma_align.sv rtl/nbl_dma_arb.sv rtl/nbl_dma_issue.sv rtl/nbl_dma_burst.sv rtl/nbl_dma_rd_client.sv rtl/nbl_dma_rd.sv rtl/nbl_dma_wr_client.sv rtl/nbl_dma_wr.sv rtl/nbl_dma.sv nbl_dma_fv.sv --top nbl_dma_fv
prep -flatten -top nbl_dma_fv
memory_map
opt -full
stat

[files]
rtl/nbl_pkg.sv ../../rtl/nbl_pkg.sv
rtl/nbl_types.svh ../../rtl/nbl_types.svh
rtl/nbl_fifo.sv ../../rtl/nbl_fifo.sv
rtl/nbl_dma_align.sv ../../rtl/nbl_dma_align.sv
rtl/nbl_dma_arb.sv ../../rtl/nbl_dma_arb.sv
rtl/nbl_dma_issue.sv ../../rtl/nbl_dma_issue.sv
rtl/nbl_dma_burst.sv ../../rtl/nbl_dma_burst.sv
rtl/nbl_dma_rd_client.sv ../../rtl/nbl_dma_rd_client.sv
rtl/nbl_dma_rd.sv ../../rtl/nbl_dma_rd.sv
rtl/nbl_dma_wr_client.sv ../../rtl/nbl_dma_wr_client.sv
rtl/nbl_dma_wr.sv ../../rtl/nbl_dma_wr.sv
rtl/nbl_dma.sv ../../rtl/nbl_dma.sv
nbl_dma_fv.sv
