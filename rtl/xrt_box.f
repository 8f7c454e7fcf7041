rtl/xrt_box_pkg.sv
rtl/xrt_box_plane.sv
rtl/xrt_box_dequant.sv
rtl/xrt_box_sort.sv
rtl/xrt_box_rotate.sv
rtl/xrt_box.sv
