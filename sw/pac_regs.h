#ifndef PAC_REGS_H
#define PAC_REGS_H

/* ACCESS TYPES */
#define PAC_ACCESS_RO  0u
#define PAC_ACCESS_RW  1u
#define PAC_ACCESS_W1C 2u

/* BUS RESPONSES */
#define PAC_RESP_OKAY   0u
#define PAC_RESP_SLVERR 2u

/* GLOBAL REGISTERS */
#define PAC_ID                       0x000u
#define PAC_ID_ACCESS                PAC_ACCESS_RO
#define PAC_ID_RESET_V4              0x0104AC1Du
#define PAC_ID_RESET_V6              0x0106AC1Du
#define PAC_ID_MAGIC_SHIFT           0u
#define PAC_ID_MAGIC_MASK            0x0000FFFFu
#define PAC_ID_MAGIC_VALUE           0xAC1Du
#define PAC_ID_VARIANT_SHIFT         16u
#define PAC_ID_VARIANT_MASK          0x00FF0000u
#define PAC_ID_VARIANT_V4            4u
#define PAC_ID_VARIANT_V6            6u
#define PAC_ID_VERSION_SHIFT         24u
#define PAC_ID_VERSION_MASK          0xFF000000u
#define PAC_ID_VERSION_VALUE         0x01u

#define PAC_UPDATE_GAP               0x004u
#define PAC_UPDATE_GAP_ACCESS        PAC_ACCESS_RW
#define PAC_UPDATE_GAP_RESET         0x00000008u
#define PAC_UPDATE_GAP_GAP_SHIFT     0u
#define PAC_UPDATE_GAP_GAP_MASK      0x0000007Fu
#define PAC_UPDATE_GAP_MIN           2u
#define PAC_UPDATE_GAP_MAX           64u

#define PAC_ERR_STATUS               0x008u
#define PAC_ERR_STATUS_ACCESS        PAC_ACCESS_W1C
#define PAC_ERR_STATUS_RESET         0x00000000u
#define PAC_ERR_STATUS_MASK          0x0000007Fu

#define PAC_IRQ_ENABLE               0x00Cu
#define PAC_IRQ_ENABLE_ACCESS        PAC_ACCESS_RW
#define PAC_IRQ_ENABLE_RESET         0x00000000u
#define PAC_IRQ_ENABLE_MASK          0x0000007Fu

#define PAC_UPDATE_ERROR_COUNT        0x010u
#define PAC_UPDATE_ERROR_COUNT_ACCESS PAC_ACCESS_RO
#define PAC_UPDATE_ERROR_COUNT_RESET  0x00000000u

#define PAC_LOOKUP_ERROR_COUNT        0x014u
#define PAC_LOOKUP_ERROR_COUNT_ACCESS PAC_ACCESS_RO
#define PAC_LOOKUP_ERROR_COUNT_RESET  0x00000000u

#define PAC_FENCE_PENDING            0x018u
#define PAC_FENCE_PENDING_ACCESS     PAC_ACCESS_RO
#define PAC_FENCE_PENDING_RESET      0x00000000u
#define PAC_FENCE_PENDING_MASK       0x0000FFFFu

#define PAC_FLIP_PENDING             0x01Cu
#define PAC_FLIP_PENDING_ACCESS      PAC_ACCESS_RO
#define PAC_FLIP_PENDING_RESET       0x00000000u
#define PAC_FLIP_PENDING_MASK        0x0000FFFFu

#define PAC_ACTIVE_EPOCH             0x020u
#define PAC_ACTIVE_EPOCH_ACCESS      PAC_ACCESS_RO
#define PAC_ACTIVE_EPOCH_RESET       0x00000000u
#define PAC_ACTIVE_EPOCH_MASK        0x0000FFFFu

#define PAC_XOFF                     0x024u
#define PAC_XOFF_ACCESS              PAC_ACCESS_RO
#define PAC_XOFF_RESET               0x00000000u
#define PAC_XOFF_MASK                0x0000FFFFu

/* Both read the build parameters of the block. */
#define PAC_BUCKET_ROWS              0x028u
#define PAC_BUCKET_ROWS_ACCESS       PAC_ACCESS_RO
#define PAC_INDEX_DEPTH              0x02Cu
#define PAC_INDEX_DEPTH_ACCESS       PAC_ACCESS_RO

/* ERROR BITS OF ERR_STATUS AND IRQ_ENABLE */
#define PAC_ERR_OPCODE               (1u << 0)
#define PAC_ERR_LENGTH               (1u << 1)
#define PAC_ERR_TENANT               (1u << 2)
#define PAC_ERR_REGION               (1u << 3)
#define PAC_ERR_RANGE                (1u << 4)
#define PAC_ERR_FRAMING              (1u << 5)
#define PAC_ERR_LOOKUP               (1u << 6)

/* PER-TENANT REGISTERS */
#define PAC_TENANTS                  16u
#define PAC_TENANT_BASE              0x100u
#define PAC_TENANT_STRIDE            0x040u
#define PAC_TENANT_REG(t, offset)    (PAC_TENANT_BASE + (t) * PAC_TENANT_STRIDE + (offset))

#define PAC_CONFIG_OFFSET            0x00u
#define PAC_CONFIG(t)                PAC_TENANT_REG(t, PAC_CONFIG_OFFSET)
#define PAC_CONFIG_ACCESS            PAC_ACCESS_RW
#define PAC_CONFIG_RESET             0x00000100u
#define PAC_CONFIG_ENABLE_SHIFT      0u
#define PAC_CONFIG_ENABLE_MASK       0x00000001u
#define PAC_CONFIG_WEIGHT_SHIFT      8u
#define PAC_CONFIG_WEIGHT_MASK       0x0000FF00u

#define PAC_BUFFER_OFFSET            0x04u
#define PAC_BUFFER(t)                PAC_TENANT_REG(t, PAC_BUFFER_OFFSET)
#define PAC_BUFFER_ACCESS            PAC_ACCESS_RW
#define PAC_BUFFER_RESET             0x00030418u
#define PAC_BUFFER_LIMIT_SHIFT       0u
#define PAC_BUFFER_LIMIT_MASK        0x000000FFu
#define PAC_BUFFER_RESERVE_SHIFT     8u
#define PAC_BUFFER_RESERVE_MASK      0x0000FF00u
#define PAC_BUFFER_XOFF_LEVEL_SHIFT  16u
#define PAC_BUFFER_XOFF_LEVEL_MASK   0x00FF0000u
/* RESERVE is at most LIMIT, and XOFF_LEVEL is below both. The reserves share the 116
   entries that the 12 headroom entries leave of the key buffer. */
#define PAC_BUFFER_LIMIT_MIN         4u
#define PAC_BUFFER_LIMIT_MAX         28u
#define PAC_BUFFER_RESERVE_MIN       4u
#define PAC_BUFFER_RESERVE_TOTAL_MAX 116u
#define PAC_BUFFER_RESERVE_RAISE_MARGIN 4u
#define PAC_BUFFER_XOFF_LEVEL_MAX    27u

#define PAC_STATUS_OFFSET            0x08u
#define PAC_STATUS(t)                PAC_TENANT_REG(t, PAC_STATUS_OFFSET)
#define PAC_STATUS_ACCESS            PAC_ACCESS_RO
#define PAC_STATUS_RESET             0x00000000u
#define PAC_STATUS_FENCE_PENDING_SHIFT 0u
#define PAC_STATUS_FENCE_PENDING_MASK  0x00000001u
#define PAC_STATUS_FLIP_PENDING_SHIFT  1u
#define PAC_STATUS_FLIP_PENDING_MASK   0x00000002u
#define PAC_STATUS_ACTIVE_EPOCH_SHIFT  2u
#define PAC_STATUS_ACTIVE_EPOCH_MASK   0x00000004u

#define PAC_DONE_COUNT_OFFSET        0x0Cu
#define PAC_DONE_COUNT(t)            PAC_TENANT_REG(t, PAC_DONE_COUNT_OFFSET)
#define PAC_DONE_COUNT_ACCESS        PAC_ACCESS_RO
#define PAC_DONE_COUNT_RESET         0x00000000u
#define PAC_DONE_COUNT_FENCE_SHIFT   0u
#define PAC_DONE_COUNT_FENCE_MASK    0x0000FFFFu
#define PAC_DONE_COUNT_FLIP_SHIFT    16u
#define PAC_DONE_COUNT_FLIP_MASK     0xFFFF0000u

/* Epoch set e (0 or 1): one REGION word followed by four SELECT words. */
#define PAC_EPOCH_SETS               2u
#define PAC_EPOCH_OFFSET             0x10u
#define PAC_EPOCH_STRIDE             0x14u

#define PAC_REGION_OFFSET(e)         (PAC_EPOCH_OFFSET + (e) * PAC_EPOCH_STRIDE)
#define PAC_REGION(t, e)             PAC_TENANT_REG(t, PAC_REGION_OFFSET(e))
#define PAC_REGION_ACCESS            PAC_ACCESS_RW
#define PAC_REGION_RESET             0x00000000u
#define PAC_REGION_BASE_SHIFT        0u
#define PAC_REGION_BASE_MASK         0x0000FFFFu
#define PAC_REGION_WIDTH_SHIFT       16u
#define PAC_REGION_WIDTH_MASK        0x001F0000u
#define PAC_REGION_VALID_SHIFT       31u
#define PAC_REGION_VALID_MASK        0x80000000u
#define PAC_REGION_WIDTH_MIN         10u
#define PAC_REGION_WIDTH_MAX         16u

/* Position p is byte p % 4 of SELECT word p / 4. V4 positions are 6 bits. */
#define PAC_SELECT_WORDS             4u
#define PAC_SELECT_OFFSET(e, w)      (PAC_REGION_OFFSET(e) + 0x04u + (w) * 4u)
#define PAC_SELECT(t, e, w)          PAC_TENANT_REG(t, PAC_SELECT_OFFSET(e, w))
#define PAC_SELECT_ACCESS            PAC_ACCESS_RW
#define PAC_SELECT_RESET             0x00000000u
#define PAC_SELECT_POSITION_SHIFT(p) (((p) % 4u) * 8u)
#define PAC_SELECT_POSITION_MASK_V4  0x3Fu
#define PAC_SELECT_POSITION_MASK_V6  0xFFu

/* PER-TENANT COUNTERS, 48 BITS */
#define PAC_COUNTER_BASE             0x800u
#define PAC_COUNTER_STRIDE           0x040u
#define PAC_COUNTER_KIND_STRIDE      0x008u
#define PAC_COUNTER_ACCESS           PAC_ACCESS_RO
#define PAC_COUNTER_RESET            0x00000000u
#define PAC_COUNTER_PASS             0u
#define PAC_COUNTER_HIT              1u
#define PAC_COUNTER_MISS             2u
#define PAC_COUNTER_BACKPRESSURE     3u
#define PAC_COUNTER_UPDATE_SLOT      4u
#define PAC_COUNTER_KINDS            5u

/* Reading LO stores HI in one shadow register that any HI address returns. */
#define PAC_COUNTER_LO(t, c) \
  (PAC_COUNTER_BASE + (t) * PAC_COUNTER_STRIDE + (c) * PAC_COUNTER_KIND_STRIDE)
#define PAC_COUNTER_HI(t, c)         (PAC_COUNTER_LO(t, c) + 0x004u)
#define PAC_COUNTER_HI_MASK          0x0000FFFFu

/* UPDATE COMMANDS */
#define PAC_UPDATE_BEAT_BITS         256u
#define PAC_UPDATE_HEADER_BITS       64u

#define PAC_OP_ROW_WRITE             1u
#define PAC_OP_SLOT_WRITE            2u
#define PAC_OP_INDEX_WRITE           3u
#define PAC_OP_SPILL_WRITE           4u
#define PAC_OP_EPOCH_FLIP            5u
#define PAC_OP_FENCE                 6u

#define PAC_BEATS_ROW_WRITE          7u
#define PAC_BEATS_SLOT_WRITE_V4      1u
#define PAC_BEATS_SLOT_WRITE_V6      2u
#define PAC_BEATS_INDEX_WRITE        1u
#define PAC_BEATS_SPILL_WRITE_V4     1u
#define PAC_BEATS_SPILL_WRITE_V6     2u
#define PAC_BEATS_EPOCH_FLIP         1u
#define PAC_BEATS_FENCE              1u

/* Header fields, bit positions within the 64-bit header */
#define PAC_HDR_OPCODE_SHIFT         0u
#define PAC_HDR_OPCODE_MASK          0x000000000000000FULL
#define PAC_HDR_TENANT_SHIFT         4u
#define PAC_HDR_TENANT_MASK          0x00000000000000F0ULL
#define PAC_HDR_ROW_SHIFT            16u
#define PAC_HDR_ROW_MASK             0x00000000FFFF0000ULL
#define PAC_HDR_SLOT_SHIFT           32u
#define PAC_HDR_SLOT_MASK            0x0000000700000000ULL
#define PAC_HDR_INDEX_ADDRESS_SHIFT  16u
#define PAC_HDR_INDEX_ADDRESS_MASK   0x00000000FFFF0000ULL
#define PAC_HDR_POINTER_SHIFT        32u
#define PAC_HDR_POINTER_MASK         0x0000FFFF00000000ULL
#define PAC_HDR_LENGTH_SHIFT         48u
#define PAC_HDR_LENGTH_MASK          0x0007000000000000ULL
#define PAC_HDR_ENTRY_VALID_SHIFT    51u
#define PAC_HDR_ENTRY_VALID_MASK     0x0008000000000000ULL
#define PAC_HDR_SPILL_ENTRY_SHIFT    16u
#define PAC_HDR_SPILL_ENTRY_MASK     0x0000000000FF0000ULL

#endif
