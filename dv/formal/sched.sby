[tasks]
cover
order
progress

[options]
~cover: mode prove
cover: mode cover
cover: depth 40

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
cover: read_slang -D SYNTHESIS -D FV_COVER xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
progress: read_slang -D SYNTHESIS -D FV_PROGRESS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
prep -top xrt_fv_sched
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
../../rtl/xrt_ram_1r1w.sv
../../rtl/xrt_fifo.sv
../../rtl/xrt_sched.sv
xrt_fv_sched.sv
