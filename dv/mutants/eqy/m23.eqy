[gold]
read_slang -D SYNTHESIS gold/xrt_fp_pkg.sv gold/xrt_fp_wsub.sv xrt_eqy_wsub.sv --top xrt_eqy_wsub
prep -flatten -top xrt_eqy_wsub
async2sync

[gate]
read_slang -D SYNTHESIS gate/xrt_fp_pkg.sv gate/xrt_fp_wsub.sv xrt_eqy_wsub.sv --top xrt_eqy_wsub
prep -flatten -top xrt_eqy_wsub
async2sync

# Only the ports are matched, so the pipeline is compared as a whole from its
# inputs and no register state that the inputs cannot reach is considered.
[match *]
nodefault
gold-match clk
gold-match p
gold-match q
gold-match y

[strategy sby]
use sby
depth 6
engine smtbmc bitwuzla
