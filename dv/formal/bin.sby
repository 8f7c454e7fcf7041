[tasks]
cover reach
flow prove
order bounded
bound bounded
checks induction

[options]
prove: mode prove
bounded: mode bmc
order: depth 14
bound: depth 16
reach: mode cover
reach: depth 40
induction: mode prove
induction: depth 20

[engines]
prove: abc pdr
bounded: abc bmc3
reach: smtbmc yices
induction: smtbmc yices

[script]
flow: read_slang -D SYNTHESIS -D FV_FLOW xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_alloc.sv xrt_bin_choice.sv xrt_bin.sv xrt_fv_bin.sv --top xrt_fv_bin
order: read_slang -D SYNTHESIS -D FV_ORDER xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_alloc.sv xrt_bin_choice.sv xrt_bin.sv xrt_fv_bin.sv --top xrt_fv_bin
bound: read_slang -D SYNTHESIS -D FV_BOUND xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_alloc.sv xrt_bin_choice.sv xrt_bin.sv xrt_fv_bin.sv --top xrt_fv_bin
cover: read_slang -D SYNTHESIS -D FV_COVER xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_alloc.sv xrt_bin_choice.sv xrt_bin.sv xrt_fv_bin.sv --top xrt_fv_bin
checks: read_slang --no-synthesis-define -D FV_CHECKS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_alloc.sv xrt_bin_choice.sv xrt_bin.sv xrt_fv_bin.sv --top xrt_fv_bin
prep -top xrt_fv_bin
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
../../rtl/xrt_alloc.sv
../../rtl/xrt_bin_choice.sv
../../rtl/xrt_bin.sv
xrt_fv_bin.sv
