MEM_PORT_BUILD := $(BUILD)/unit/mem_port
MEM_PORT_RTL := rtl/xrt_fp_pkg.sv rtl/xrt_pkg.sv rtl/xrt_mem_port.sv
MEM_PORT_TB := dv/unit/mem_port/tb_mem_port.sv
# The testbench models use blocking updates across always blocks on purpose.
MEM_PORT_VFLAGS := $(VERILATOR_FLAGS) --binary --top-module tb_mem_port -Wno-fatal -Wno-lint -Wno-style
MEM_PORT_SEEDS ?= 1 2 3

UNIT_TESTS += test-mem_port

$(MEM_PORT_BUILD)/Vtb_mem_port: $(MEM_PORT_RTL) $(MEM_PORT_TB)
	mkdir -p $(MEM_PORT_BUILD)
	$(VERILATOR) $(MEM_PORT_VFLAGS) -Mdir $(MEM_PORT_BUILD) -o Vtb_mem_port $(MEM_PORT_RTL) $(MEM_PORT_TB)

.PHONY: test-mem_port
test-mem_port: $(MEM_PORT_BUILD)/Vtb_mem_port
	@fail=0; \
	for s in $(MEM_PORT_SEEDS); do \
	  if $(MEM_PORT_BUILD)/Vtb_mem_port +verilator+seed+$$s +verilator+rand+reset+2 $(call cov_file,mem_port_seed_$$s) \
	    > $(MEM_PORT_BUILD)/seed_$$s.log 2>&1; then echo "mem_port seed $$s: pass"; \
	  else echo "mem_port seed $$s: FAIL, see $(MEM_PORT_BUILD)/seed_$$s.log"; fail=1; fi; \
	done; \
	exit $$fail
