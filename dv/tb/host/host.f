rtl/nbl_pkg.sv
rtl/nbl_host_regs.sv
rtl/nbl_host_fetch.sv
rtl/nbl_host_jobs.sv
rtl/nbl_host_slots.sv
rtl/nbl_host_table.sv
rtl/nbl_host.sv
dv/tb/host/tb_host.sv
