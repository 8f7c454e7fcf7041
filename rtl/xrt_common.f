rtl/xrt_ram_1p.sv
rtl/xrt_ram_1r1w.sv
rtl/xrt_fifo.sv
rtl/xrt_fifo_ram.sv
rtl/xrt_skid.sv
rtl/xrt_rr_arb.sv
