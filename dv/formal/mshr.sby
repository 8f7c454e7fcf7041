[tasks]
cover
order
progress
progress_regs4

[options]
~cover: mode prove
cover: mode cover
cover: depth 40

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_mshr.sv xrt_fv_mshr.sv --top xrt_fv_mshr
cover: read_slang -D SYNTHESIS -D FV_COVER xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_mshr.sv xrt_fv_mshr.sv --top xrt_fv_mshr
progress: read_slang -D SYNTHESIS -D FV_PROGRESS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_mshr.sv xrt_fv_mshr.sv --top xrt_fv_mshr
progress_regs4: read_slang -D SYNTHESIS -D FV_PROGRESS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_mshr.sv xrt_fv_mshr.sv -G REGS=4 --top xrt_fv_mshr
prep -top xrt_fv_mshr
flatten
memory_map
setundef -zero -init
opt -full
opt_dff -sat
opt -full
opt_dff -sat
opt -full

[files]
../../rtl/xrt_fp_pkg.sv
../../rtl/xrt_pkg.sv
../../rtl/xrt_ram_1p.sv
../../rtl/xrt_fetch_mshr.sv
xrt_fv_mshr.sv
