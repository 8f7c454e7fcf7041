/* The register header is kept apart from the model's headers, whose status
   names it shares. */
#include "xrt_regs.h"

unsigned int tb_version(void) { return XRT_VERSION_VALUE; }
unsigned int tb_bin_ctrl_reset(void) { return XRT_BIN_CTRL_RESET; }
unsigned int tb_bin_skip_reset(void) { return XRT_BIN_SKIP_RESET; }
