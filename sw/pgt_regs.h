/* Phosgenite-TSN registers */

#ifndef PGT_REGS_H
#define PGT_REGS_H

#include <stdint.h>

/* Block geometry */
#define PGT_PORTS 8u
#define PGT_CLASSES 8u
#define PGT_QUEUES 64u
#define PGT_STREAMS 256u
#define PGT_ATBL_SETS 512u
#define PGT_ATBL_WAYS 4u
#define PGT_STBL_SETS 128u
#define PGT_STBL_WAYS 4u
#define PGT_GCL_ENTRIES 64u
#define PGT_ETS_DEPTH 7u
#define PGT_CELLS 1024u
#define PGT_DESCRIPTORS 2048u

/* Identification and global control */
#define PGT_ID 0x0000u
#define PGT_CTRL 0x0004u
#define PGT_PORT_ENABLE 0x0008u
#define PGT_PORT_ROLE 0x000Cu
#define PGT_IRQ_STATUS 0x0010u
#define PGT_IRQ_ENABLE 0x0014u
#define PGT_AGE_PERIOD 0x0018u
#define PGT_LEARN_FAIL 0x001Cu
#define PGT_BANK_MARKS 0x0020u
#define PGT_BANK_TIMING 0x0024u
#define PGT_BANK_STATUS 0x0028u
#define PGT_FRER_TICK 0x002Cu
#define PGT_FRER_LATENT 0x0030u
#define PGT_FREE_CELLS 0x0034u
#define PGT_FREE_DESC 0x0038u
#define PGT_MIN_SLEEP 0x003Cu

/* Per-port and per-queue configuration */
#define PGT_PORT_CFG(p) (0x0040u + 4u * (uint32_t)(p))
#define PGT_NONSTREAM_MASK(p) (0x0060u + 4u * (uint32_t)(p))
#define PGT_QUEUE(p, c) (8u * (uint32_t)(p) + (uint32_t)(c))
#define PGT_QUEUE_THRESHOLD(q) (0x0100u + 4u * (uint32_t)(q))

/* Address table access */
#define PGT_ATBL_CMD 0x0200u
#define PGT_ATBL_DATA0 0x0204u
#define PGT_ATBL_DATA1 0x0208u
#define PGT_ATBL_DATA2 0x020Cu

/* Stream table access */
#define PGT_STBL_CMD 0x0220u
#define PGT_STBL_DATA0 0x0224u
#define PGT_STBL_DATA1 0x0228u
#define PGT_STBL_DATA2 0x022Cu
#define PGT_STBL_FIND 0x0230u

/* FRER access */
#define PGT_FRER_CMD 0x0240u
#define PGT_FRER_CFG 0x0244u
#define PGT_FRER_STATE 0x0248u
#define PGT_FRER_COUNT 0x024Cu

/* Egress timestamp records */
#define PGT_ETS_BASE 0x0800u
#define PGT_ETS_STRIDE 0x0020u
#define PGT_ETS(p) (PGT_ETS_BASE + PGT_ETS_STRIDE * (uint32_t)(p))
#define PGT_ETS_STATUS(p) (PGT_ETS(p) + 0x00u)
#define PGT_ETS_DATA0(p) (PGT_ETS(p) + 0x04u)
#define PGT_ETS_DATA1(p) (PGT_ETS(p) + 0x08u)
#define PGT_ETS_DATA2(p) (PGT_ETS(p) + 0x0Cu)
#define PGT_ETS_DATA3(p) (PGT_ETS(p) + 0x10u)

/* Gate scheduler */
#define PGT_GATE_BASE 0x0C00u
#define PGT_GATE_STRIDE 0x0040u
#define PGT_GATE(p) (PGT_GATE_BASE + PGT_GATE_STRIDE * (uint32_t)(p))
#define PGT_GATE_CTRL(p) (PGT_GATE(p) + 0x00u)
#define PGT_GATE_BASE_NS(p) (PGT_GATE(p) + 0x04u)
#define PGT_GATE_BASE_SEC_LO(p) (PGT_GATE(p) + 0x08u)
#define PGT_GATE_BASE_SEC_HI(p) (PGT_GATE(p) + 0x0Cu)
#define PGT_GATE_CYCLE(p) (PGT_GATE(p) + 0x10u)
#define PGT_GATE_LENGTH(p) (PGT_GATE(p) + 0x14u)
#define PGT_GATE_HOLD_ADVANCE(p) (PGT_GATE(p) + 0x18u)
#define PGT_GATE_WAKE_LEAD(p) (PGT_GATE(p) + 0x1Cu)
#define PGT_GATE_INDEX(p) (PGT_GATE(p) + 0x20u)
#define PGT_GATE_ENTRY(p) (PGT_GATE(p) + 0x24u)
#define PGT_GATE_INTERVAL(p) (PGT_GATE(p) + 0x28u)
#define PGT_GATE_STATUS(p) (PGT_GATE(p) + 0x2Cu)

/* Per-port event counters */
#define PGT_COUNTER_BASE 0x1000u
#define PGT_COUNTER_STRIDE 0x0040u
#define PGT_COUNTER(p, k) \
  (PGT_COUNTER_BASE + PGT_COUNTER_STRIDE * (uint32_t)(p) + 4u * (uint32_t)(k))

/* Counter indexes */
#define PGT_CNT_RX_FRAMES 0u
#define PGT_CNT_RX_OCTETS 1u
#define PGT_CNT_RX_ERROR 2u
#define PGT_CNT_RX_RUNT 3u
#define PGT_CNT_RX_OVERSIZE 4u
#define PGT_CNT_RX_TRUNCATED 5u
#define PGT_CNT_RX_NO_CELL 6u
#define PGT_CNT_TX_EXPRESS 7u
#define PGT_CNT_TX_PREEMPT 8u
#define PGT_CNT_DROP_QUEUE 9u
#define PGT_CNT_DROP_DESC 10u
#define PGT_CNT_TX_UNDERRUN 11u
#define PGT_CNT_FLOODED 12u
#define PGT_CNT_FILTERED 13u
#define PGT_CNT_DROP_NO_PORT 14u
#define PGT_CNT_PER_PORT 15u

/* ID fields */
#define PGT_ID_MAGIC 0x5047u
#define PGT_ID_VERSION 0x01u
#define PGT_ID_MAGIC_SHIFT 16u
#define PGT_ID_MAGIC_MASK 0xFFFF0000u
#define PGT_ID_VERSION_SHIFT 8u
#define PGT_ID_VERSION_MASK 0x0000FF00u
#define PGT_ID_STRAP_SHIFT 0u
#define PGT_ID_STRAP_MASK 0x00000003u

/* Strap values */
#define PGT_STRAP_PLANE_A 0u
#define PGT_STRAP_PLANE_B 1u
#define PGT_STRAP_ZONE 2u

/* CTRL fields */
#define PGT_CTRL_LEARN 0x00000001u
#define PGT_CTRL_AGING 0x00000002u

/* Interrupt bits */
#define PGT_IRQ_ETS(p) (1u << (uint32_t)(p))
#define PGT_IRQ_ETS_MASK 0x000000FFu
#define PGT_IRQ_LEARN_FAIL 0x00000100u
#define PGT_IRQ_FRER_LATENT 0x00000200u
#define PGT_IRQ_GATE_SWAP 0x00000400u
#define PGT_IRQ_BUFFER_DROP 0x00000800u
#define PGT_IRQ_RX_ERROR 0x00001000u
#define PGT_IRQ_STICKY_MASK 0x00001F00u
#define PGT_IRQ_ALL_MASK 0x00001FFFu

/* AGE_PERIOD, FRER_TICK and MIN_SLEEP fields */
#define PGT_AGE_PERIOD_MASK 0x00FFFFFFu
#define PGT_FRER_TICK_MASK 0x00FFFFFFu
#define PGT_MIN_SLEEP_MASK 0x00FFFFFFu

/* BANK_MARKS fields */
#define PGT_BANK_MARKS_LOW_SHIFT 0u
#define PGT_BANK_MARKS_LOW_MASK 0x000007FFu
#define PGT_BANK_MARKS_HIGH_SHIFT 16u
#define PGT_BANK_MARKS_HIGH_MASK 0x07FF0000u

/* BANK_TIMING fields */
#define PGT_BANK_TIMING_WAKE_SHIFT 0u
#define PGT_BANK_TIMING_WAKE_MASK 0x000000FFu
#define PGT_BANK_TIMING_HOLDOFF_SHIFT 16u
#define PGT_BANK_TIMING_HOLDOFF_MASK 0x00FF0000u

/* BANK_STATUS fields */
#define PGT_BANK_STATUS_SLEEP_SHIFT 0u
#define PGT_BANK_STATUS_SLEEP_MASK 0x000000FFu
#define PGT_BANK_STATUS_USABLE_SHIFT 8u
#define PGT_BANK_STATUS_USABLE_MASK 0x0000FF00u

/* FRER_LATENT fields */
#define PGT_FRER_LATENT_PERIOD_SHIFT 0u
#define PGT_FRER_LATENT_PERIOD_MASK 0x0000FFFFu
#define PGT_FRER_LATENT_DIFF_SHIFT 16u
#define PGT_FRER_LATENT_DIFF_MASK 0xFFFF0000u

/* FREE_CELLS and FREE_DESC fields */
#define PGT_FREE_CELLS_MASK 0x000007FFu
#define PGT_FREE_DESC_MASK 0x00000FFFu

/* PORT_CFG fields */
#define PGT_PORT_CFG_PVID_SHIFT 0u
#define PGT_PORT_CFG_PVID_MASK 0x00000FFFu
#define PGT_PORT_CFG_PCP_SHIFT 12u
#define PGT_PORT_CFG_PCP_MASK 0x00007000u
#define PGT_PORT_CFG_PATH_SHIFT 16u
#define PGT_PORT_CFG_PATH_MASK 0x00FF0000u
#define PGT_PORT_CFG_LEARN 0x01000000u

/* QUEUE_THRESHOLD fields */
#define PGT_QUEUE_THRESHOLD_MASK 0x000007FFu

/* Table and FRER command fields */
#define PGT_CMD_BUSY 0x80000000u
#define PGT_CMD_OP_SHIFT 24u
#define PGT_CMD_OP_MASK 0x03000000u
#define PGT_TBL_OP_READ 1u
#define PGT_TBL_OP_WRITE 2u
#define PGT_TBL_OP_FIND 3u

/* ATBL_CMD fields */
#define PGT_ATBL_CMD_SET_SHIFT 0u
#define PGT_ATBL_CMD_SET_MASK 0x000001FFu
#define PGT_ATBL_CMD_WAY_SHIFT 16u
#define PGT_ATBL_CMD_WAY_MASK 0x00030000u
#define PGT_ATBL_CMD_HIT 0x40000000u

/* ATBL_DATA fields */
#define PGT_ATBL_DATA1_MAC_HI_MASK 0x0000FFFFu
#define PGT_ATBL_DATA1_VID_SHIFT 16u
#define PGT_ATBL_DATA1_VID_MASK 0x0FFF0000u
#define PGT_ATBL_DATA2_MASK_SHIFT 0u
#define PGT_ATBL_DATA2_MASK_MASK 0x000000FFu
#define PGT_ATBL_DATA2_VALID 0x00000100u
#define PGT_ATBL_DATA2_STATIC 0x00000200u
#define PGT_ATBL_DATA2_AGE 0x00000400u

/* STBL_CMD fields */
#define PGT_STBL_CMD_SET_SHIFT 0u
#define PGT_STBL_CMD_SET_MASK 0x0000007Fu
#define PGT_STBL_CMD_WAY_SHIFT 16u
#define PGT_STBL_CMD_WAY_MASK 0x00030000u
#define PGT_STBL_CMD_HIT 0x40000000u

/* STBL_FIND fields, invalid ways one bit per way */
#define PGT_STBL_FIND_SET_A_SHIFT 0u
#define PGT_STBL_FIND_SET_A_MASK 0x0000007Fu
#define PGT_STBL_FIND_INVALID_A_SHIFT 8u
#define PGT_STBL_FIND_INVALID_A_MASK 0x00000F00u
#define PGT_STBL_FIND_SET_B_SHIFT 16u
#define PGT_STBL_FIND_SET_B_MASK 0x007F0000u
#define PGT_STBL_FIND_INVALID_B_SHIFT 24u
#define PGT_STBL_FIND_INVALID_B_MASK 0x0F000000u

/* STBL_DATA fields */
#define PGT_STBL_DATA1_MAC_HI_MASK 0x0000FFFFu
#define PGT_STBL_DATA1_VID_SHIFT 16u
#define PGT_STBL_DATA1_VID_MASK 0x0FFF0000u
#define PGT_STBL_DATA1_VALID 0x80000000u
#define PGT_STBL_DATA2_MASK_SHIFT 0u
#define PGT_STBL_DATA2_MASK_MASK 0x000000FFu
#define PGT_STBL_DATA2_HANDLE_SHIFT 8u
#define PGT_STBL_DATA2_HANDLE_MASK 0x0000FF00u

/* FRER_CMD fields */
#define PGT_FRER_CMD_HANDLE_SHIFT 0u
#define PGT_FRER_CMD_HANDLE_MASK 0x000000FFu
#define PGT_FRER_CMD_COUNTER_SHIFT 16u
#define PGT_FRER_CMD_COUNTER_MASK 0x000F0000u
#define PGT_FRER_OP_READ 1u
#define PGT_FRER_OP_WRITE_CFG 2u
#define PGT_FRER_OP_RESET 3u

/* FRER_CFG fields */
#define PGT_FRER_CFG_GENERATE 0x00000001u
#define PGT_FRER_CFG_RECOVER 0x00000002u
#define PGT_FRER_CFG_HISTORY_SHIFT 8u
#define PGT_FRER_CFG_HISTORY_MASK 0x00001F00u
#define PGT_FRER_CFG_TIMEOUT_SHIFT 16u
#define PGT_FRER_CFG_TIMEOUT_MASK 0xFFFF0000u

/* FRER_STATE fields */
#define PGT_FRER_STATE_GEN_SHIFT 0u
#define PGT_FRER_STATE_GEN_MASK 0x0000FFFFu
#define PGT_FRER_STATE_RECOV_SHIFT 16u
#define PGT_FRER_STATE_RECOV_MASK 0xFFFF0000u

/* FRER counter selects */
#define PGT_FRER_CNT_PASSED 0u
#define PGT_FRER_CNT_DISCARDED 1u
#define PGT_FRER_CNT_OUT_OF_ORDER 2u
#define PGT_FRER_CNT_ROGUE 3u
#define PGT_FRER_CNT_LOST 4u
#define PGT_FRER_CNT_TAGGED 5u
#define PGT_FRER_CNT_UNTAGGED 6u
#define PGT_FRER_CNT_RESETS 7u
#define PGT_FRER_CNT_LATENT 8u
#define PGT_FRER_COUNTERS 9u

/* ETS fields */
#define PGT_ETS_STATUS_WAITING 0x00000001u
#define PGT_ETS_DATA2_SEC_HI_MASK 0x0000FFFFu
#define PGT_ETS_DATA2_CLASS_SHIFT 16u
#define PGT_ETS_DATA2_CLASS_MASK 0x00070000u
#define PGT_ETS_DATA2_PREEMPT 0x00080000u

/* GATE_CTRL fields */
#define PGT_GATE_CTRL_ENABLE 0x00000001u
#define PGT_GATE_CTRL_COMMIT 0x00000002u
#define PGT_GATE_CTRL_ARMED 0x00000004u
#define PGT_GATE_CTRL_REALIGNING 0x00000008u

/* GATE list fields */
#define PGT_GATE_BASE_SEC_HI_MASK 0x0000FFFFu
#define PGT_GATE_LENGTH_MASK 0x0000007Fu
#define PGT_GATE_INDEX_MASK 0x0000003Fu
#define PGT_GATE_ENTRY_GATES_SHIFT 0u
#define PGT_GATE_ENTRY_GATES_MASK 0x000000FFu
#define PGT_GATE_ENTRY_OP_SHIFT 8u
#define PGT_GATE_ENTRY_OP_MASK 0x00000300u
#define PGT_GATE_OP_SET 0u
#define PGT_GATE_OP_SET_HOLD 1u
#define PGT_GATE_OP_SET_RELEASE 2u
#define PGT_GATE_MIN_INTERVAL_NS 512u

/* GATE_STATUS fields */
#define PGT_GATE_STATUS_ENTRY_MASK 0x0000003Fu
#define PGT_GATE_STATUS_BANK 0x00000100u
#define PGT_GATE_STATUS_LPI 0x00000200u
#define PGT_GATE_STATUS_HOLD 0x00000400u

/* Reset values */
#define PGT_CTRL_RESET 0x00000003u
#define PGT_AGE_PERIOD_RESET 0x00010000u
#define PGT_BANK_MARKS_RESET 0x00C00040u
#define PGT_BANK_TIMING_RESET 0x00400010u
#define PGT_FRER_TICK_RESET 0x000927C0u
#define PGT_FRER_LATENT_RESET 0x001003E8u
#define PGT_MIN_SLEEP_RESET 0x00002710u
#define PGT_PORT_CFG_RESET 0x01000001u
#define PGT_QUEUE_THRESHOLD_RESET 0x00000100u

/* CRC register of a VID and MAC under one polynomial, MAC bit 47 first on the wire */
static inline uint32_t pgt_key_crc(uint32_t vid, uint64_t mac, uint32_t polynomial)
{
  uint64_t key = ((uint64_t)(vid & 0xFFFu) << 48) | (mac & 0xFFFFFFFFFFFFull);
  uint32_t crc = 0xFFFFFFFFu;
  int bit;

  /* Shift the key in, MSB first */
  for (bit = 59; bit >= 0; bit--) {
    uint32_t feedback = (crc >> 31) ^ (uint32_t)((key >> bit) & 1u);
    crc = (crc << 1) ^ (feedback ? polynomial : 0u);
  }

  return crc;
}

/* Address table set of a VID and MAC */
static inline uint32_t pgt_atbl_set(uint32_t vid, uint64_t mac)
{
  return pgt_key_crc(vid, mac, 0x04C11DB7u) & (PGT_ATBL_SETS - 1u);
}

/* Stream table candidate sets of a VID and DA */
static inline uint32_t pgt_stbl_set_a(uint32_t vid, uint64_t mac)
{
  return pgt_key_crc(vid, mac, 0x04C11DB7u) & (PGT_STBL_SETS - 1u);
}

static inline uint32_t pgt_stbl_set_b(uint32_t vid, uint64_t mac)
{
  return pgt_key_crc(vid, mac, 0x1EDC6F41u) & (PGT_STBL_SETS - 1u);
}

#endif /* PGT_REGS_H */
