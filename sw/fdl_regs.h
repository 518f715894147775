/* Fundao-TL APB registers: byte offsets, fields and reset values */

#ifndef FDL_REGS_H
#define FDL_REGS_H

#include <stdint.h>

/* Identification */
#define FDL_ID                      0x0000u
#define FDL_ID_RESET                0x0F101DF0u
#define FDL_ID_VENDOR_MASK          0x0000FFFFu
#define FDL_ID_BLOCK_SHIFT          16
#define FDL_ID_BLOCK_MASK           0xFFFF0000u

#define FDL_VERSION                 0x0004u
#define FDL_VERSION_RESET           0x00000100u
#define FDL_VERSION_MINOR_MASK      0x000000FFu
#define FDL_VERSION_MAJOR_SHIFT     8
#define FDL_VERSION_MAJOR_MASK      0x0000FF00u

/* Control and link */
#define FDL_CTRL                    0x0008u
#define FDL_CTRL_RESET              0x00000000u
#define FDL_CTRL_LINK_DOWN          (1u << 0)  /* RW */
#define FDL_CTRL_RETRAIN            (1u << 1)  /* W1P, reads 0 */

#define FDL_LINK_STATUS             0x000Cu
#define FDL_LINK_STATUS_STATE_MASK  0x00000003u
#define FDL_LINK_STATE_DOWN         0u
#define FDL_LINK_STATE_INIT         1u
#define FDL_LINK_STATE_UP           2u
#define FDL_LINK_STATE_RETRAIN      3u

#define FDL_TC_VC_MAP               0x0010u
#define FDL_TC_VC_MAP_RESET         0x000000F0u
#define FDL_TC_VC_MAP_MASK          0x000000FFu

#define FDL_BAR_SIZE                0x0014u
#define FDL_BAR_SIZE_RESET          0x00001014u
#define FDL_BAR_SIZE_PF_LOG2_SHIFT  0
#define FDL_BAR_SIZE_PF_LOG2_MASK   0x0000003Fu
#define FDL_BAR_SIZE_VF_LOG2_SHIFT  8
#define FDL_BAR_SIZE_VF_LOG2_MASK   0x00003F00u

/* Credit partition shadows: headers in bits 8:0, data lines in bits 24:16 */
#define FDL_PART_SHARED             0x0020u
#define FDL_PART_P0                 0x0024u
#define FDL_PART_NP0                0x0028u
#define FDL_PART_P1                 0x002Cu
#define FDL_PART_NP1                0x0030u
#define FDL_PART_CAP                0x0034u
#define FDL_PART_HDR_SHIFT          0
#define FDL_PART_HDR_MASK           0x000001FFu
#define FDL_PART_DATA_SHIFT         16
#define FDL_PART_DATA_MASK          0x01FF0000u
#define FDL_PART_SHARED_RESET       0x00C000C0u
#define FDL_PART_P0_RESET           0x00180030u
#define FDL_PART_NP0_RESET          0x00080030u
#define FDL_PART_P1_RESET           0x00180030u
#define FDL_PART_NP1_RESET          0x00080030u
#define FDL_PART_CAP_RESET          0x00C000C0u
#define FDL_PART_VALUE(hdr, data) \
  ((((uint32_t)(hdr) << FDL_PART_HDR_SHIFT) & FDL_PART_HDR_MASK) | \
   (((uint32_t)(data) << FDL_PART_DATA_SHIFT) & FDL_PART_DATA_MASK))

#define FDL_PART_COMMIT             0x0038u
#define FDL_PART_COMMIT_GO          (1u << 0)  /* W1P */

/* Interrupts, W1C status and RW enable with the same bits */
#define FDL_IRQ_STATUS              0x0040u
#define FDL_IRQ_ENABLE              0x0044u
#define FDL_IRQ_ERROR               (1u << 0)
#define FDL_IRQ_CONTAIN             (1u << 1)
#define FDL_IRQ_FIRST               (1u << 2)

/* Error codes, bit n of a status word is code n */
#define FDL_ERR_MALFORMED           1u
#define FDL_ERR_UNSUPPORTED         2u
#define FDL_ERR_UNEXPECTED_CPL      3u
#define FDL_ERR_CPL_STATUS          4u
#define FDL_ERR_POISONED            5u
#define FDL_ERR_CPL_TIMEOUT         6u
#define FDL_ERR_TRANS_FAULT         7u
#define FDL_ERR_AXI_MGR_RESP        8u
#define FDL_ERR_AXI_SUB_BURST       9u
#define FDL_ERR_LINK_DOWN           10u  /* not used, never set */
#define FDL_ERR_FUNC_RESET          11u  /* not used, never set */
#define FDL_ERR_BIT(code)           (1u << (code))

#define FDL_GLOBAL_ERR_STATUS       0x0048u  /* W1C */

/* First-error log */
#define FDL_FIRST_ERR_INFO                0x0050u
#define FDL_FIRST_ERR_INFO_VALID          (1u << 0)  /* W1C clears the log */
#define FDL_FIRST_ERR_INFO_FUNC_KNOWN     (1u << 1)
#define FDL_FIRST_ERR_INFO_UNCORRECTABLE  (1u << 2)
#define FDL_FIRST_ERR_INFO_CODE_SHIFT     4
#define FDL_FIRST_ERR_INFO_CODE_MASK      0x000000F0u
#define FDL_FIRST_ERR_INFO_FUNC_SHIFT     8
#define FDL_FIRST_ERR_INFO_FUNC_MASK      0x00003F00u
#define FDL_FIRST_ERR_HDR(word)           (0x0054u + 4u * (uint32_t)(word))  /* word 0..3 */

/* Event counters, saturating, any write clears */
#define FDL_STAT_COUNT(id)          (0x0080u + 4u * (uint32_t)(id))  /* id 0..15 */
#define FDL_STAT_FLIT_TX            0u
#define FDL_STAT_NOP_TX             1u
#define FDL_STAT_REPLAY_TX          2u
#define FDL_STAT_FLIT_RX            3u
#define FDL_STAT_FLIT_BAD           4u
#define FDL_STAT_FEC_CORRECTED      5u
#define FDL_STAT_CRC_ERROR          6u
#define FDL_STAT_SNAK_TX            7u
#define FDL_STAT_GBN_TX             8u
#define FDL_STAT_REPLAY_TIMER       9u
#define FDL_STAT_TLP_TX             10u  /* counted as the packer places a TLP start */
#define FDL_STAT_TLP_RX             11u  /* counted as the receiver hands a TLP on */
#define FDL_STAT_MALFORMED          12u
#define FDL_STAT_DROP_LINKDOWN      13u
#define FDL_STAT_HOLD_FULL          14u
#define FDL_STAT_DUPLICATE          15u

/* Per-function vectors, functions 0..31 in word 0 and 32..63 in word 1 */
#define FDL_CONTAIN_EN(word)        (0x0100u + 4u * (uint32_t)(word))  /* RW */
#define FDL_CONTAINED(word)         (0x0108u + 4u * (uint32_t)(word))  /* W1C */
#define FDL_FUNC_RESET(word)        (0x0110u + 4u * (uint32_t)(word))  /* RO */
#define FDL_ERR_PENDING(word)       (0x0118u + 4u * (uint32_t)(word))  /* RO */
#define FDL_FUNC_WORD(func)         ((uint32_t)(func) >> 5)
#define FDL_FUNC_BIT(func)          (1u << ((uint32_t)(func) & 31u))

/* Per-function error status, W1C */
#define FDL_FUNC_ERR_STATUS(func)   (0x0400u + 4u * (uint32_t)(func))  /* func 0..63 */

#define FDL_NUM_FUNCTIONS           64u
#define FDL_NUM_STATS               16u

#endif /* FDL_REGS_H */
