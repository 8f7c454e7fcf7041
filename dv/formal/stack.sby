[tasks]
cover
order
entries

[options]
order: mode bmc
order: depth 15
entries: mode bmc
entries: depth 18
cover: mode cover
cover: depth 24

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D FV_ORDER xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_rr_arb.sv xrt_stack_mem.sv xrt_stack_slots.sv xrt_stack.sv xrt_fv_stack.sv --top xrt_fv_stack
entries: read_slang -D SYNTHESIS -D FV_ENTRIES xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_rr_arb.sv xrt_stack_mem.sv xrt_stack_slots.sv xrt_stack.sv xrt_fv_stack.sv --top xrt_fv_stack
cover: read_slang -D SYNTHESIS -D FV_COVER -D FV_QUIET xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_rr_arb.sv xrt_stack_mem.sv xrt_stack_slots.sv xrt_stack.sv xrt_fv_stack.sv --top xrt_fv_stack
prep -top xrt_fv_stack
flatten
memory_map
opt -full
setundef -zero -init
opt -full
techmap
opt -fast
setundef -anyseq
opt -fast

[files]
../../rtl/xrt_fp_pkg.sv
../../rtl/xrt_pkg.sv
../../rtl/xrt_ram_1r1w.sv
../../rtl/xrt_fifo.sv
../../rtl/xrt_rr_arb.sv
../../rtl/xrt_stack_mem.sv
../../rtl/xrt_stack_slots.sv
../../rtl/xrt_stack.sv
xrt_fv_stack.sv
