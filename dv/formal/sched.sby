[tasks]
cover reach
order prove
progress prove
order_epoch1 prove
progress_epoch1 prove
cover_slots4 reach
merge_slots4 induction
merge_slots4_epoch2 induction
merge_slots8 induction

[options]
prove: mode prove
reach: mode cover
reach: depth 40
induction: mode prove
induction: depth 3

[engines]
prove: abc pdr
reach: smtbmc bitwuzla
induction: smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
cover: read_slang -D SYNTHESIS -D FV_COVER -G EPOCH_RAYS=1 xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
progress: read_slang -D SYNTHESIS -D FV_PROGRESS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
order_epoch1: read_slang -D SYNTHESIS -G EPOCH_RAYS=1 xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
progress_epoch1: read_slang -D SYNTHESIS -D FV_PROGRESS -G EPOCH_RAYS=1 xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
cover_slots4: read_slang -D SYNTHESIS -D FV_COVER -D FV_TWO_CANDIDATES -G NUM_SLOTS=4 -G EPOCH_RAYS=1 xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
merge_slots4: read_slang -D SYNTHESIS -D FV_MERGE -G NUM_SLOTS=4 -G EPOCH_RAYS=1 xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
merge_slots4_epoch2: read_slang -D SYNTHESIS -D FV_MERGE -G NUM_SLOTS=4 xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
merge_slots8: read_slang -D SYNTHESIS -D FV_MERGE -G NUM_SLOTS=8 -G EPOCH_RAYS=1 xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1r1w.sv xrt_fifo.sv xrt_sched.sv xrt_fv_sched.sv --top xrt_fv_sched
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
