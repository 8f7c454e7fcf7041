[tasks]
waiters
lines
bursts
credits
cover
waiters_regs4
lines_regs4
bursts_regs4
credits_regs4

[options]
waiters: mode prove
waiters: depth 4
lines: mode prove
lines: depth 4
bursts: mode prove
bursts: depth 4
credits: mode prove
cover: mode cover
cover: depth 40
waiters_regs4: mode prove
waiters_regs4: depth 4
lines_regs4: mode prove
lines_regs4: depth 4
bursts_regs4: mode prove
bursts_regs4: depth 4
credits_regs4: mode prove

[engines]
waiters: smtbmc yices
lines: smtbmc yices
bursts: smtbmc yices
credits: abc pdr
cover: smtbmc yices
waiters_regs4: smtbmc yices
lines_regs4: smtbmc yices
bursts_regs4: smtbmc yices
credits_regs4: abc pdr

[script]
waiters: read_slang -D SYNTHESIS -D FV_WAITERS -D FV_REPLAY_STATE xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_tags.sv xrt_fetch_mshr.sv xrt_fetch_replay.sv xrt_fetch.sv xrt_fv_fetch.sv --top xrt_fv_fetch
lines: read_slang -D SYNTHESIS -D FV_LINES -D FV_REPLAY_STATE xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_tags.sv xrt_fetch_mshr.sv xrt_fetch_replay.sv xrt_fetch.sv xrt_fv_fetch.sv --top xrt_fv_fetch
bursts: read_slang -D SYNTHESIS -D FV_BURSTS -D FV_REPLAY_STATE xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_tags.sv xrt_fetch_mshr.sv xrt_fetch_replay.sv xrt_fetch.sv xrt_fv_fetch.sv --top xrt_fv_fetch
credits: read_slang -D SYNTHESIS -D FV_CREDITS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_tags.sv xrt_fetch_mshr.sv xrt_fetch_replay.sv xrt_fetch.sv xrt_fv_fetch.sv --top xrt_fv_fetch
cover: read_slang -D SYNTHESIS -D FV_COVER xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_tags.sv xrt_fetch_mshr.sv xrt_fetch_replay.sv xrt_fetch.sv xrt_fv_fetch.sv --top xrt_fv_fetch
waiters_regs4: read_slang -D SYNTHESIS -D FV_WAITERS -D FV_REPLAY_STATE xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_tags.sv xrt_fetch_mshr.sv xrt_fetch_replay.sv xrt_fetch.sv xrt_fv_fetch.sv -G REGS=4 --top xrt_fv_fetch
lines_regs4: read_slang -D SYNTHESIS -D FV_LINES -D FV_REPLAY_STATE xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_tags.sv xrt_fetch_mshr.sv xrt_fetch_replay.sv xrt_fetch.sv xrt_fv_fetch.sv -G REGS=4 --top xrt_fv_fetch
bursts_regs4: read_slang -D SYNTHESIS -D FV_BURSTS -D FV_REPLAY_STATE xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_tags.sv xrt_fetch_mshr.sv xrt_fetch_replay.sv xrt_fetch.sv xrt_fv_fetch.sv -G REGS=4 --top xrt_fv_fetch
credits_regs4: read_slang -D SYNTHESIS -D FV_CREDITS xrt_fp_pkg.sv xrt_pkg.sv xrt_ram_1p.sv xrt_fetch_tags.sv xrt_fetch_mshr.sv xrt_fetch_replay.sv xrt_fetch.sv xrt_fv_fetch.sv -G REGS=4 --top xrt_fv_fetch
prep -top xrt_fv_fetch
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
../../rtl/xrt_fetch_tags.sv
../../rtl/xrt_fetch_mshr.sv
../../rtl/xrt_fetch_replay.sv
../../rtl/xrt_fetch.sv
xrt_fv_fetch.sv
