-f rtl/xrt_fp.f
rtl/xrt_pkg.sv
-f rtl/xrt_common.f
-f rtl/xrt_tri.f
-f rtl/xrt_trav.f
rtl/xrt_fetch_tags.sv
rtl/xrt_fetch_mshr.sv
rtl/xrt_fetch_replay.sv
rtl/xrt_fetch.sv
rtl/xrt_mem_port.sv
-f rtl/xrt_box.f
rtl/xrt_alloc.sv
rtl/xrt_bin_choice.sv
rtl/xrt_bin.sv
rtl/xrt_intake.sv
-f rtl/xrt_xform.f
rtl/xrt_sched.sv
rtl/xrt_return.sv
rtl/xrt_ctrl.sv
rtl/xrt_top.sv
