[tasks]
cover
responses
progress
resume
resume_stale

[options]
responses: mode prove
progress: mode prove
resume: mode prove
resume_stale: mode prove
cover: mode cover
cover: depth 40

[engines]
responses: abc pdr
progress: abc pdr
resume: abc pdr
resume_stale: abc pdr
cover: smtbmc yices

[script]
responses: read_slang -D SYNTHESIS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_skid.sv xrt_return.sv xrt_fv_return.sv --top xrt_fv_return
cover: read_slang -D SYNTHESIS -D FV_COVER xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_skid.sv xrt_return.sv xrt_fv_return.sv --top xrt_fv_return
progress: read_slang -D SYNTHESIS -D FV_PROGRESS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_skid.sv xrt_return.sv xrt_fv_return.sv --top xrt_fv_return
resume: read_slang -D SYNTHESIS -D FV_RESUME xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_skid.sv xrt_return.sv xrt_fv_return.sv --top xrt_fv_return
resume_stale: read_slang -D SYNTHESIS -D FV_RESUME -D FV_NO_EARLY_RESUME xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_skid.sv xrt_return.sv xrt_fv_return.sv --top xrt_fv_return
prep -top xrt_fv_return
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
../../rtl/xrt_skid.sv
../../rtl/xrt_return.sv
xrt_fv_return.sv
