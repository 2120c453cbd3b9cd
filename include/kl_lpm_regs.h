#ifndef KL_LPM_REGS_H
#define KL_LPM_REGS_H

#include <stdint.h>

/* register offsets */
#define KL_LPM_ID                0x000u
#define KL_LPM_VERSION           0x004u
#define KL_LPM_STATUS            0x008u
#define KL_LPM_CONTROL           0x00Cu
#define KL_LPM_IRQ_STATUS        0x010u
#define KL_LPM_IRQ_ENABLE        0x014u
#define KL_LPM_RECORD_BASE_LO    0x018u
#define KL_LPM_RECORD_BASE_HI    0x01Cu
#define KL_LPM_CMD_WORD(n)       (0x020u + 4u * (uint32_t)(n))
#define KL_LPM_CMD_PUSH          0x040u
#define KL_LPM_CMD_FREE          0x044u
#define KL_LPM_CPL_WORD0         0x048u
#define KL_LPM_CPL_WORD1         0x04Cu
#define KL_LPM_CPL_POP           0x050u
#define KL_LPM_CPL_COUNT         0x054u
#define KL_LPM_ECC_CORRECTED     0x060u
#define KL_LPM_ECC_UNCORRECTABLE 0x064u
#define KL_LPM_ECC_LAST          0x068u
#define KL_LPM_CMD_ACCEPTED      0x070u
#define KL_LPM_CMD_FAILED        0x074u
#define KL_LPM_CMD_OVERFLOW      0x078u
#define KL_LPM_HOST_ERRORS       0x07Cu
#define KL_LPM_FLIPS             0x080u
#define KL_LPM_UNIT_LEAKS        0x084u
#define KL_LPM_FREE_SELECT       0x090u
#define KL_LPM_FREE_COUNT        0x094u
#define KL_LPM_DEFERRED_COUNT    0x098u
#define KL_LPM_ECC_LOOKUP_CORRECTED     0x0A0u
#define KL_LPM_ECC_LOOKUP_UNCORRECTABLE 0x0A4u
#define KL_LPM_ECC_LOOKUP_LAST          0x0A8u

/* sizes and fixed values */
#define KL_LPM_ID_VALUE       0x4B4C504Du
#define KL_LPM_CMD_WORDS      8u
#define KL_LPM_CMD_FIFO_DEPTH 64u
#define KL_LPM_CPL_FIFO_DEPTH 64u

/* VERSION */
#define KL_LPM_VERSION_MINOR_SHIFT 0u
#define KL_LPM_VERSION_MINOR_MASK  0x000000FFu
#define KL_LPM_VERSION_MAJOR_SHIFT 8u
#define KL_LPM_VERSION_MAJOR_MASK  0x0000FF00u
#define KL_LPM_VERSION_BUILD_B     0x00010000u

/* STATUS */
#define KL_LPM_STATUS_INIT_DONE         0x00000001u
#define KL_LPM_STATUS_FATAL_HOST_MEMORY 0x00000002u
#define KL_LPM_STATUS_FATAL_FREE_LIST   0x00000004u
#define KL_LPM_STATUS_FATAL_RECORD      0x00000008u
#define KL_LPM_STATUS_CMD_LEVEL_SHIFT   16u
#define KL_LPM_STATUS_CMD_LEVEL_MASK    0x007F0000u
#define KL_LPM_STATUS_CPL_LEVEL_SHIFT   24u
#define KL_LPM_STATUS_CPL_LEVEL_MASK    0x7F000000u

/* CONTROL */
#define KL_LPM_CONTROL_SCRUB_ENABLE 0x00000001u

/* IRQ_STATUS and IRQ_ENABLE */
#define KL_LPM_IRQ_COMPLETION    0x00000001u
#define KL_LPM_IRQ_UNCORRECTABLE 0x00000002u
#define KL_LPM_IRQ_FATAL         0x00000004u
#define KL_LPM_IRQ_OVERFLOW      0x00000008u

/* RECORD_BASE_LO */
#define KL_LPM_RECORD_BASE_LO_MASK 0xFFFFF000u

/* ECC_LAST and ECC_LOOKUP_LAST */
#define KL_LPM_ECC_LAST_LINE_MASK    0x00FFFFFFu
#define KL_LPM_ECC_LAST_MEMORY_SHIFT 24u
#define KL_LPM_ECC_LAST_MEMORY_MASK  0xFF000000u

/* memory numbers in ECC_LAST */
#define KL_LPM_MEM_DESCRIPTOR         0u
#define KL_LPM_MEM_ROOT_FENCE         1u
#define KL_LPM_MEM_ROOT_RUN           2u
#define KL_LPM_MEM_DIRECT(root)       (3u + (uint32_t)(root))
#define KL_LPM_MEM_WALK_FENCE(stage)  (8u + 2u * ((uint32_t)(stage) - 1u))
#define KL_LPM_MEM_WALK_RUN(stage)    (9u + 2u * ((uint32_t)(stage) - 1u))
#define KL_LPM_MEM_ECMP_MEMBER        24u
#define KL_LPM_MEM_ECMP_BOUNDARY      25u
#define KL_LPM_MEM_NEXT_HOP           26u
#define KL_LPM_MEM_COMMAND            27u
#define KL_LPM_MEM_CHANGE_LIST        52u

/* command word 0 */
#define KL_LPM_CMD0_OPCODE_SHIFT 0u
#define KL_LPM_CMD0_OPCODE_MASK  0x0000000Fu
#define KL_LPM_CMD0_LENGTH_SHIFT 8u
#define KL_LPM_CMD0_LENGTH_MASK  0x0000FF00u
#define KL_LPM_CMD0_TAG_SHIFT    16u
#define KL_LPM_CMD0_TAG_MASK     0xFFFF0000u

/* command word 1 */
#define KL_LPM_CMD1_VRF_SHIFT          0u
#define KL_LPM_CMD1_VRF_MASK           0x000003FFu
#define KL_LPM_CMD1_FAMILY_IPV6        0x00000400u
#define KL_LPM_CMD1_RESULT_INDEX_SHIFT 12u
#define KL_LPM_CMD1_RESULT_INDEX_MASK  0x0FFFF000u
#define KL_LPM_CMD1_RESULT_ECMP        0x10000000u

/* command words 2 to 7, address word 7 holding bits 127:96 */
#define KL_LPM_CMD_OPERAND_LO  2u
#define KL_LPM_CMD_OPERAND_HI  3u
#define KL_LPM_CMD_ADDRESS(n)  (4u + (uint32_t)(n))

/* NEXT_HOP_WRITE operand */
#define KL_LPM_NH_INDEX_SHIFT  0u
#define KL_LPM_NH_INDEX_MASK   0x0000FFFFu
#define KL_LPM_NH_ACTION_SHIFT 16u
#define KL_LPM_NH_ACTION_MASK  0x00030000u

/* ECMP_MEMBER_REPLACE operand, next-hop index in operand high bits 15:0 */
#define KL_LPM_ECMP_GROUP_SHIFT  0u
#define KL_LPM_ECMP_GROUP_MASK   0x00000FFFu
#define KL_LPM_ECMP_MEMBER_SHIFT 12u
#define KL_LPM_ECMP_MEMBER_MASK  0x0003F000u
#define KL_LPM_ECMP_NH_MASK      0x0000FFFFu

/* ECMP_WEIGHT_WRITE operand, group as above */
#define KL_LPM_ECMP_LAST_MEMBER_SHIFT 12u
#define KL_LPM_ECMP_LAST_MEMBER_MASK  0x0003F000u
#define KL_LPM_ECMP_CHUNK_SHIFT       18u
#define KL_LPM_ECMP_CHUNK_MASK        0x000C0000u
#define KL_LPM_ECMP_APPLY             0x00100000u

/* VRF_CONFIGURE operand */
#define KL_LPM_VRF_ENABLE             0x00000001u
#define KL_LPM_VRF_DIRECT             0x00000002u
#define KL_LPM_VRF_DIRECT_ROOT_SHIFT  2u
#define KL_LPM_VRF_DIRECT_ROOT_MASK   0x0000000Cu
#define KL_LPM_VRF_MISS_ACTION_SHIFT  4u
#define KL_LPM_VRF_MISS_ACTION_MASK   0x00000030u

/* opcodes */
#define KL_LPM_OP_ROUTE_ADD           0x1u
#define KL_LPM_OP_ROUTE_MODIFY        0x2u
#define KL_LPM_OP_ROUTE_DELETE        0x3u
#define KL_LPM_OP_NEXT_HOP_WRITE      0x4u
#define KL_LPM_OP_ECMP_MEMBER_REPLACE 0x5u
#define KL_LPM_OP_ECMP_WEIGHT_WRITE   0x6u
#define KL_LPM_OP_VRF_CONFIGURE       0x7u
#define KL_LPM_OP_TXN_BEGIN           0x8u
#define KL_LPM_OP_TXN_COMMIT          0x9u

/* actions */
#define KL_LPM_ACTION_FORWARD 0x0u
#define KL_LPM_ACTION_DROP    0x1u
#define KL_LPM_ACTION_PUNT    0x2u

/* completion word 0, word 1 is the detail */
#define KL_LPM_CPL0_TAG_SHIFT    0u
#define KL_LPM_CPL0_TAG_MASK     0x0000FFFFu
#define KL_LPM_CPL0_OPCODE_SHIFT 16u
#define KL_LPM_CPL0_OPCODE_MASK  0x000F0000u
#define KL_LPM_CPL0_STATUS_SHIFT 20u
#define KL_LPM_CPL0_STATUS_MASK  0x00F00000u

/* completion status */
#define KL_LPM_CPL_STATUS_OK          0x0u
#define KL_LPM_CPL_STATUS_BAD_COMMAND 0x1u
#define KL_LPM_CPL_STATUS_EXISTS      0x2u
#define KL_LPM_CPL_STATUS_NOT_FOUND   0x3u
#define KL_LPM_CPL_STATUS_CAPACITY    0x4u
#define KL_LPM_CPL_STATUS_TXN_ORDER   0x5u
#define KL_LPM_CPL_STATUS_HOST_MEMORY 0x6u
#define KL_LPM_CPL_STATUS_BUSY        0x7u
#define KL_LPM_CPL_STATUS_FATAL       0x8u
#define KL_LPM_CPL_STATUS_ECC         0x9u

/* field helpers */
static inline uint32_t kl_lpm_cmd_word0(uint32_t opcode, uint32_t length, uint32_t tag)
{
    return ((opcode << KL_LPM_CMD0_OPCODE_SHIFT) & KL_LPM_CMD0_OPCODE_MASK) |
           ((length << KL_LPM_CMD0_LENGTH_SHIFT) & KL_LPM_CMD0_LENGTH_MASK) |
           ((tag << KL_LPM_CMD0_TAG_SHIFT) & KL_LPM_CMD0_TAG_MASK);
}

static inline uint32_t kl_lpm_cmd_word1(uint32_t vrf, int ipv6, int ecmp, uint32_t index)
{
    return ((vrf << KL_LPM_CMD1_VRF_SHIFT) & KL_LPM_CMD1_VRF_MASK) |
           (ipv6 ? KL_LPM_CMD1_FAMILY_IPV6 : 0u) |
           (ecmp ? KL_LPM_CMD1_RESULT_ECMP : 0u) |
           ((index << KL_LPM_CMD1_RESULT_INDEX_SHIFT) & KL_LPM_CMD1_RESULT_INDEX_MASK);
}

static inline uint32_t kl_lpm_cpl_tag(uint32_t word0)
{
    return (word0 & KL_LPM_CPL0_TAG_MASK) >> KL_LPM_CPL0_TAG_SHIFT;
}

static inline uint32_t kl_lpm_cpl_opcode(uint32_t word0)
{
    return (word0 & KL_LPM_CPL0_OPCODE_MASK) >> KL_LPM_CPL0_OPCODE_SHIFT;
}

static inline uint32_t kl_lpm_cpl_status(uint32_t word0)
{
    return (word0 & KL_LPM_CPL0_STATUS_MASK) >> KL_LPM_CPL0_STATUS_SHIFT;
}

#endif
