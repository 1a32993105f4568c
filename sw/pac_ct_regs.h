#ifndef PAC_CT_REGS_H
#define PAC_CT_REGS_H

/* ACCESS TYPES */
#define PAC_CT_ACCESS_RO  0u
#define PAC_CT_ACCESS_RW  1u

/* BUS RESPONSES */
#define PAC_CT_RESP_OKAY   0u
#define PAC_CT_RESP_SLVERR 2u

/* BLOCK SIZES */
#define PAC_CT_TENANTS              16u
#define PAC_CT_WAYS                 2u
#define PAC_CT_SLOTS_PER_ROW        4u
#define PAC_CT_STASH_ENTRIES        32u
#define PAC_CT_STASH_CAP            2u
#define PAC_CT_ROWS_PER_WAY_MIN     1024u
#define PAC_CT_ROWS_PER_WAY_MAX     65536u
#define PAC_CT_ROWS_PER_WAY_V4      8192u
#define PAC_CT_ROWS_PER_WAY_V6      4096u
#define PAC_CT_CAPACITY(rows)       (PAC_CT_WAYS * PAC_CT_SLOTS_PER_ROW * (rows) + PAC_CT_STASH_ENTRIES)

/* GLOBAL REGISTERS */
#define PAC_CT_ID                         0x000u
#define PAC_CT_ID_ACCESS                  PAC_CT_ACCESS_RO
#define PAC_CT_ID_RESET                   0x50435401u

#define PAC_CT_CONFIG                     0x004u
#define PAC_CT_CONFIG_ACCESS              PAC_CT_ACCESS_RO
#define PAC_CT_CONFIG_ROWS_PER_WAY_SHIFT  0u
#define PAC_CT_CONFIG_ROWS_PER_WAY_MASK   0x0001FFFFu
#define PAC_CT_CONFIG_V6_SHIFT            31u
#define PAC_CT_CONFIG_V6_MASK             0x80000000u

#define PAC_CT_CTRL                       0x008u
#define PAC_CT_CTRL_ACCESS                PAC_CT_ACCESS_RW
#define PAC_CT_CTRL_RESET                 0x00000000u
#define PAC_CT_CTRL_ENABLE_SHIFT          0u
#define PAC_CT_CTRL_ENABLE_MASK           0x00000001u

#define PAC_CT_STATUS                     0x00Cu
#define PAC_CT_STATUS_ACCESS              PAC_CT_ACCESS_RO
#define PAC_CT_STATUS_CLEAR_BUSY_SHIFT    0u
#define PAC_CT_STATUS_CLEAR_BUSY_MASK     0x00000001u
#define PAC_CT_STATUS_MAILBOX_PENDING_SHIFT 1u
#define PAC_CT_STATUS_MAILBOX_PENDING_MASK  0x00000002u

#define PAC_CT_TICK_CYCLES                0x010u
#define PAC_CT_TICK_CYCLES_ACCESS         PAC_CT_ACCESS_RW
#define PAC_CT_TICK_CYCLES_RESET          4500000u
#define PAC_CT_TICK_CYCLES_SHIFT          0u
#define PAC_CT_TICK_CYCLES_MASK           0x00FFFFFFu
#define PAC_CT_TICK_CYCLES_MIN            1u

#define PAC_CT_TICK                       0x014u
#define PAC_CT_TICK_ACCESS                PAC_CT_ACCESS_RO
#define PAC_CT_TICK_RESET                 0x00000000u
#define PAC_CT_TICK_SHIFT                 0u
#define PAC_CT_TICK_MASK                  0x0000FFFFu

#define PAC_CT_SCAN_GAP                   0x018u
#define PAC_CT_SCAN_GAP_ACCESS            PAC_CT_ACCESS_RW
#define PAC_CT_SCAN_GAP_RESET             16u
#define PAC_CT_SCAN_GAP_SHIFT             0u
#define PAC_CT_SCAN_GAP_MASK              0x0000FFFFu
#define PAC_CT_SCAN_GAP_MIN               1u

#define PAC_CT_MAINT_GAP                  0x01Cu
#define PAC_CT_MAINT_GAP_ACCESS           PAC_CT_ACCESS_RW
#define PAC_CT_MAINT_GAP_RESET            4u
#define PAC_CT_MAINT_GAP_SHIFT            0u
#define PAC_CT_MAINT_GAP_MASK             0x0000001Fu
#define PAC_CT_MAINT_GAP_MIN              2u
#define PAC_CT_MAINT_GAP_MAX              16u

#define PAC_CT_MAX_WALK                   0x020u
#define PAC_CT_MAX_WALK_ACCESS            PAC_CT_ACCESS_RW
#define PAC_CT_MAX_WALK_RESET             32u
#define PAC_CT_MAX_WALK_SHIFT             0u
#define PAC_CT_MAX_WALK_MASK              0x000000FFu
#define PAC_CT_MAX_WALK_MIN               1u

/* A write of TICK_CYCLES, SCAN_GAP or MAINT_GAP is refused unless the new settings
   pass this test, so that a scan pass ends within 16,384 ticks. */
#define PAC_CT_SCAN_PASS_TICKS            16384u
#define PAC_CT_SCAN_RULE_OK(rows, tick_cycles, scan_gap, maint_gap) \
  ((unsigned long long)(rows) * ((unsigned long long)(scan_gap) + 4ull * (maint_gap) + 32ull) \
   <= (unsigned long long)PAC_CT_SCAN_PASS_TICKS * (tick_cycles))

#define PAC_CT_FLUSH_PENDING              0x024u
#define PAC_CT_FLUSH_PENDING_ACCESS       PAC_CT_ACCESS_RO
#define PAC_CT_FLUSH_PENDING_RESET        0x00000000u
#define PAC_CT_FLUSH_PENDING_MASK         0x0000FFFFu

#define PAC_CT_EPOCHS                     0x028u
#define PAC_CT_EPOCHS_ACCESS              PAC_CT_ACCESS_RO
#define PAC_CT_EPOCHS_RESET               0x00000000u
#define PAC_CT_EPOCHS_MASK                0x0000FFFFu

#define PAC_CT_STASH_USED                 0x02Cu
#define PAC_CT_STASH_USED_ACCESS          PAC_CT_ACCESS_RO
#define PAC_CT_STASH_USED_RESET           0x00000000u
#define PAC_CT_STASH_USED_SHIFT           0u
#define PAC_CT_STASH_USED_MASK            0x0000003Fu

/* GLOBAL COUNTERS, 32 BITS, WRAPPING */
#define PAC_CT_COUNTER_ACCESS             PAC_CT_ACCESS_RO
#define PAC_CT_COUNTER_RESET              0x00000000u
#define PAC_CT_EVENTS_SENT                0x030u
#define PAC_CT_EVENTS_DROPPED             0x034u
#define PAC_CT_MOVES                      0x038u
#define PAC_CT_WALK_LIMITS                0x03Cu
#define PAC_CT_SCAN_PASSES                0x040u

/* TIMEOUTS, ONE PER STATE, IN TICKS */
#define PAC_CT_TIMEOUT_BASE               0x080u
#define PAC_CT_TIMEOUT(s)                 (PAC_CT_TIMEOUT_BASE + (s) * 4u)
#define PAC_CT_TIMEOUT_ACCESS             PAC_CT_ACCESS_RW
#define PAC_CT_TIMEOUT_SHIFT              0u
#define PAC_CT_TIMEOUT_MASK               0x00007FFFu
#define PAC_CT_TIMEOUTS                   10u
#define PAC_CT_TIMEOUT_RESET_SYN_SENT     12000u
#define PAC_CT_TIMEOUT_RESET_SYN_RECV     6000u
#define PAC_CT_TIMEOUT_RESET_ESTABLISHED  32767u
#define PAC_CT_TIMEOUT_RESET_FIN_WAIT     12000u
#define PAC_CT_TIMEOUT_RESET_CLOSE_WAIT   6000u
#define PAC_CT_TIMEOUT_RESET_LAST_ACK     3000u
#define PAC_CT_TIMEOUT_RESET_TIME_WAIT    12000u
#define PAC_CT_TIMEOUT_RESET_CLOSE        1000u
#define PAC_CT_TIMEOUT_RESET_UNREPLIED    3000u
#define PAC_CT_TIMEOUT_RESET_REPLIED      18000u

/* PER-TENANT REGISTERS */
#define PAC_CT_STASH_CHARGE_BASE          0x0C0u
#define PAC_CT_STASH_CHARGE(t)            (PAC_CT_STASH_CHARGE_BASE + (t) * 4u)
#define PAC_CT_STASH_CHARGE_ACCESS        PAC_CT_ACCESS_RO
#define PAC_CT_STASH_CHARGE_RESET         0x00000000u
#define PAC_CT_STASH_CHARGE_SHIFT         0u
#define PAC_CT_STASH_CHARGE_MASK          0x00000003u

/* LIMIT resets to the capacity and is refused above it. */
#define PAC_CT_LIMIT_BASE                 0x180u
#define PAC_CT_LIMIT(t)                   (PAC_CT_LIMIT_BASE + (t) * 4u)
#define PAC_CT_LIMIT_ACCESS               PAC_CT_ACCESS_RW
#define PAC_CT_LIMIT_RESET(rows)          PAC_CT_CAPACITY(rows)
#define PAC_CT_LIMIT_SHIFT                0u
#define PAC_CT_LIMIT_MASK                 0x000FFFFFu

#define PAC_CT_COUNT_BASE                 0x1C0u
#define PAC_CT_COUNT(t)                   (PAC_CT_COUNT_BASE + (t) * 4u)
#define PAC_CT_COUNT_ACCESS               PAC_CT_ACCESS_RO
#define PAC_CT_COUNT_RESET                0x00000000u
#define PAC_CT_COUNT_SHIFT                0u
#define PAC_CT_COUNT_MASK                 0x000FFFFFu

/* SECRET KEYS
   Word 0 holds k[0] in bit 31. They are refused while CTRL.ENABLE, CLEAR_BUSY or
   MAILBOX_PENDING is 1, or while any COUNT is not 0. */
#define PAC_CT_HASH_KEY_WORDS_V4          5u
#define PAC_CT_HASH_KEY_WORDS_V6          11u
#define PAC_CT_HASH_KEY0_BASE             0x100u
#define PAC_CT_HASH_KEY1_BASE             0x140u
#define PAC_CT_HASH_KEY(w, i)             (PAC_CT_HASH_KEY0_BASE + (w) * 0x40u + (i) * 4u)
#define PAC_CT_HASH_KEY_ACCESS            PAC_CT_ACCESS_RW
#define PAC_CT_HASH_KEY_RESET             0x00000000u

/* MAILBOX
   A write of a key register or MBOX_COMMAND is refused while MBOX_STATUS.PENDING is 1. */
#define PAC_CT_MBOX_TENANT                0x200u
#define PAC_CT_MBOX_TENANT_ACCESS         PAC_CT_ACCESS_RW
#define PAC_CT_MBOX_TENANT_RESET          0x00000000u
#define PAC_CT_MBOX_TENANT_TENANT_SHIFT   0u
#define PAC_CT_MBOX_TENANT_TENANT_MASK    0x0000000Fu
#define PAC_CT_MBOX_TENANT_PROTOCOL_SHIFT 8u
#define PAC_CT_MBOX_TENANT_PROTOCOL_MASK  0x0000FF00u

#define PAC_CT_MBOX_PORTS                 0x204u
#define PAC_CT_MBOX_PORTS_ACCESS          PAC_CT_ACCESS_RW
#define PAC_CT_MBOX_PORTS_RESET           0x00000000u
#define PAC_CT_MBOX_PORTS_DST_PORT_SHIFT  0u
#define PAC_CT_MBOX_PORTS_DST_PORT_MASK   0x0000FFFFu
#define PAC_CT_MBOX_PORTS_SRC_PORT_SHIFT  16u
#define PAC_CT_MBOX_PORTS_SRC_PORT_MASK   0xFFFF0000u

/* Word i holds address bits 32 i + 31 to 32 i. V4 has word 0 only. */
#define PAC_CT_MBOX_ADDR_WORDS_V4         1u
#define PAC_CT_MBOX_ADDR_WORDS_V6         4u
#define PAC_CT_MBOX_SRC_ADDR_BASE         0x210u
#define PAC_CT_MBOX_SRC_ADDR(i)           (PAC_CT_MBOX_SRC_ADDR_BASE + (i) * 4u)
#define PAC_CT_MBOX_DST_ADDR_BASE         0x220u
#define PAC_CT_MBOX_DST_ADDR(i)           (PAC_CT_MBOX_DST_ADDR_BASE + (i) * 4u)
#define PAC_CT_MBOX_ADDR_ACCESS           PAC_CT_ACCESS_RW
#define PAC_CT_MBOX_ADDR_RESET            0x00000000u

/* A write starts the command. It is refused while CLEAR_BUSY is 1, for an INSERT whose
   STATE does not suit the protocol (0 to 7 for TCP, 8 or 9 otherwise), and for a FLUSH
   of a tenant whose FLUSH_PENDING bit is set. */
#define PAC_CT_MBOX_COMMAND               0x230u
#define PAC_CT_MBOX_COMMAND_ACCESS        PAC_CT_ACCESS_RW
#define PAC_CT_MBOX_COMMAND_RESET         0x00000000u
#define PAC_CT_MBOX_COMMAND_COMMAND_SHIFT 0u
#define PAC_CT_MBOX_COMMAND_COMMAND_MASK  0x00000003u
#define PAC_CT_MBOX_COMMAND_STATE_SHIFT   4u
#define PAC_CT_MBOX_COMMAND_STATE_MASK    0x000000F0u

#define PAC_CT_MBOX_STATUS                0x234u
#define PAC_CT_MBOX_STATUS_ACCESS         PAC_CT_ACCESS_RO
#define PAC_CT_MBOX_STATUS_RESET          0x00000000u
#define PAC_CT_MBOX_STATUS_PENDING_SHIFT  0u
#define PAC_CT_MBOX_STATUS_PENDING_MASK   0x00000001u
#define PAC_CT_MBOX_STATUS_STATUS_SHIFT   4u
#define PAC_CT_MBOX_STATUS_STATUS_MASK    0x00000070u
#define PAC_CT_MBOX_STATUS_REPLY_SHIFT    7u
#define PAC_CT_MBOX_STATUS_REPLY_MASK     0x00000080u
#define PAC_CT_MBOX_STATUS_STATE_SHIFT    8u
#define PAC_CT_MBOX_STATUS_STATE_MASK     0x00000F00u

/* RESULT COUNTERS, KEYS ONLY, 32 BITS, WRAPPING */
#define PAC_CT_RESULTS_BASE               0x400u
#define PAC_CT_RESULTS_STRIDE             0x040u
#define PAC_CT_RESULTS(k, t)              (PAC_CT_RESULTS_BASE + (k) * PAC_CT_RESULTS_STRIDE + (t) * 4u)
#define PAC_CT_RESULTS_ACCESS             PAC_CT_ACCESS_RO
#define PAC_CT_RESULTS_RESET              0x00000000u

/* MAILBOX COMMANDS */
#define PAC_CT_COMMAND_LOOKUP             0u
#define PAC_CT_COMMAND_INSERT             1u
#define PAC_CT_COMMAND_DELETE             2u
#define PAC_CT_COMMAND_FLUSH              3u

/* RESULT AND MAILBOX STATUSES */
#define PAC_CT_STATUS_HIT                 0u
#define PAC_CT_STATUS_NEW                 1u
#define PAC_CT_STATUS_MISS                2u
#define PAC_CT_STATUS_INVALID             3u
#define PAC_CT_STATUS_FULL                4u
#define PAC_CT_STATUS_LIMIT               5u
#define PAC_CT_STATUSES                   6u

/* CONNECTION STATES */
#define PAC_CT_STATE_SYN_SENT             0u
#define PAC_CT_STATE_SYN_RECV             1u
#define PAC_CT_STATE_ESTABLISHED          2u
#define PAC_CT_STATE_FIN_WAIT             3u
#define PAC_CT_STATE_CLOSE_WAIT           4u
#define PAC_CT_STATE_LAST_ACK             5u
#define PAC_CT_STATE_TIME_WAIT            6u
#define PAC_CT_STATE_CLOSE                7u
#define PAC_CT_STATE_UNREPLIED            8u
#define PAC_CT_STATE_REPLIED              9u
#define PAC_CT_STATE_NONE                 15u
#define PAC_CT_PROTOCOL_TCP               6u

/* EVENT CAUSES */
#define PAC_CT_CAUSE_AGED                 0u
#define PAC_CT_CAUSE_FLUSHED              1u
#define PAC_CT_CAUSE_REPLACED             2u

#endif
