rtl/xrt_xform_check.sv
rtl/xrt_xform_apply.sv
rtl/xrt_xform_interp.sv
rtl/xrt_xform.sv
