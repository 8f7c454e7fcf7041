rtl/xrt_fp_pkg.sv
rtl/xrt_fp_add.sv
rtl/xrt_fp_mul.sv
rtl/xrt_fp_wsub.sv
rtl/xrt_fp_rcp.sv
rtl/xrt_xf_add.sv
rtl/xrt_xf_mul.sv
rtl/xrt_xf_rcp.sv
rtl/xrt_xf_rot_mul.sv
