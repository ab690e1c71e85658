// =============================================================================
// tb_regs.h : register header and the release's own values
// =============================================================================
#ifndef TB_REGS_H
#define TB_REGS_H

#include "tk_irs_regs.h"

// BUILD.VERSION (Tackle-IRS Interface, Section 7.3)
#define TB_VERSION_VALUE 0x0101u

#endif  // TB_REGS_H
