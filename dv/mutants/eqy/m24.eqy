[gold]
read_slang -D SYNTHESIS gold/xrt_fp_pkg.sv gold/xrt_pkg.sv gold/xrt_ctrl.sv --top xrt_ctrl
prep -flatten -top xrt_ctrl
async2sync
setundef -zero -init

[gate]
read_slang -D SYNTHESIS gate/xrt_fp_pkg.sv gate/xrt_pkg.sv gate/xrt_ctrl.sv --top xrt_ctrl
prep -flatten -top xrt_ctrl
async2sync
setundef -zero -init

# Only the ports are matched, so the unit is compared as a whole from its
# inputs, from a common start state.
[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match apb_req
gold-match apb_rsp
gold-match regs
gold-match invalidate
gold-match idle
gold-match ray_accept
gold-match slots_in_use
gold-match err_valid
gold-match err
gold-match perf
gold-match irq

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
