#include <stdio.h>

#include "kl_lpm_regs.h"

_Static_assert(KL_LPM_CMD_WORD(7) == 0x03Cu, "last staging word");
_Static_assert(KL_LPM_CMD_ADDRESS(3) == 7u, "address word holding bits 127:96");
_Static_assert(KL_LPM_MEM_WALK_RUN(8) == 23u, "last walk memory");
_Static_assert(KL_LPM_UNIT_LEAKS == KL_LPM_FLIPS + 4u, "leak counter after the flips");
_Static_assert(KL_LPM_MEM_CHANGE_LIST == 52u, "change contexts' unit lists");

int main(void)
{
    int failed = 0;
    uint32_t word0 = kl_lpm_cmd_word0(KL_LPM_OP_ROUTE_ADD, 24u, 0xBEEFu);
    uint32_t word1 = kl_lpm_cmd_word1(1023u, 1, 1, 0xFFFFu);
    uint32_t cpl = 0xBEEFu | (KL_LPM_OP_TXN_COMMIT << KL_LPM_CPL0_OPCODE_SHIFT) |
                   (KL_LPM_CPL_STATUS_ECC << KL_LPM_CPL0_STATUS_SHIFT);

    failed += word0 != 0xBEEF1801u;
    failed += word1 != 0x1FFFF7FFu;
    failed += kl_lpm_cpl_tag(cpl) != 0xBEEFu;
    failed += kl_lpm_cpl_opcode(cpl) != KL_LPM_OP_TXN_COMMIT;
    failed += kl_lpm_cpl_status(cpl) != KL_LPM_CPL_STATUS_ECC;
    printf("%d passed, %d failed\n", 5 - failed, failed);
    return failed != 0;
}
