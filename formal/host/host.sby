[tasks]
order
progress
order2
progress2
progress2slow

[options]
mode prove
order: depth 3
progress: depth 32
order2: depth 3
progress2: depth 32
progress2slow: depth 47

[engines]
smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D FORMAL -I rtl rtl/nbl_pkg.sv rtl/nbl_host_regs.sv rtl/nbl_host_fetch.sv rtl/nbl_host_jobs.sv nbl_host_fv.sv --top nbl_host_fv
progress: read_slang -G FAIR=1 -G RETIRE_BOUND=32 -G FETCH_BOUND=20 -D NBL_FV_ASSUME_SAFETY -D SYNTHESIS -D FORMAL -I rtl rtl/nbl_pkg.sv rtl/nbl_host_regs.sv rtl/nbl_host_fetch.sv rtl/nbl_host_jobs.sv nbl_host_fv.sv --top nbl_host_fv
order2: read_slang -G PIPES=2 -G JOBS=4 -D SYNTHESIS -D FORMAL -I rtl rtl/nbl_pkg.sv rtl/nbl_host_regs.sv rtl/nbl_host_fetch.sv rtl/nbl_host_jobs.sv nbl_host_fv.sv --top nbl_host_fv
progress2: read_slang -G PIPES=2 -G JOBS=4 -G FAIR=1 -G RETIRE_BOUND=32 -G FETCH_BOUND=20 -D NBL_FV_ASSUME_SAFETY -D SYNTHESIS -D FORMAL -I rtl rtl/nbl_pkg.sv rtl/nbl_host_regs.sv rtl/nbl_host_fetch.sv rtl/nbl_host_jobs.sv nbl_host_fv.sv --top nbl_host_fv
progress2slow: read_slang -G PIPES=2 -G JOBS=4 -G FAIR=1 -G CORE_WAIT=10 -G RETIRE_BOUND=47 -G FETCH_BOUND=20 -D NBL_FV_ASSUME_SAFETY -D SYNTHESIS -D FORMAL -I rtl rtl/nbl_pkg.sv rtl/nbl_host_regs.sv rtl/nbl_host_fetch.sv rtl/nbl_host_jobs.sv nbl_host_fv.sv --top nbl_host_fv
prep -flatten -top nbl_host_fv
opt -full

[files]
rtl/nbl_pkg.sv ../../rtl/nbl_pkg.sv
rtl/nbl_host_regs.sv ../../rtl/nbl_host_regs.sv
rtl/nbl_host_fetch.sv ../../rtl/nbl_host_fetch.sv
rtl/nbl_host_jobs.sv ../../rtl/nbl_host_jobs.sv
nbl_host_fv.sv
