rtl/xrt_trav_pkg.sv
rtl/xrt_trav_next.sv
rtl/xrt_trav_decide.sv
rtl/xrt_trav_queue.sv
rtl/xrt_trav_fifo.sv
rtl/xrt_trav.sv
rtl/xrt_stack_mem.sv
rtl/xrt_stack_slots.sv
rtl/xrt_stack.sv
rtl/xrt_raystore.sv
