rtl/nbl_pkg.sv
rtl/nbl_ram_1p.sv
rtl/nbl_ram_2p.sv
rtl/nbl_sync_reset.sv
rtl/nbl_fifo.sv
