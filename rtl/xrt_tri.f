rtl/xrt_tri_pkg.sv
rtl/xrt_tri_delay.sv
rtl/xrt_tri_tester.sv
rtl/xrt_tri_combine.sv
rtl/xrt_tri.sv
