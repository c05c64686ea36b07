#ifndef CAL_FCE_REGS_H
#define CAL_FCE_REGS_H

/* REGISTER OFFSETS (bytes from the APB base, 32-bit registers) */
#define CAL_REG_ID                 0x000u
#define CAL_REG_CTRL               0x004u
#define CAL_REG_STATUS             0x008u
#define CAL_REG_VXLAN_PORT         0x00Cu
#define CAL_REG_PORT_CFG0          0x010u
#define CAL_REG_PORT_CFG(n)        (CAL_REG_PORT_CFG0 + 4u * (unsigned)(n))
#define CAL_REG_DEFAULT_ACTION     0x020u
#define CAL_REG_EXCEPTION_ACTION   0x024u
#define CAL_REG_FRAG_TIMEOUT       0x028u
#define CAL_REG_FRAG_PRESCALE      0x02Cu
#define CAL_REG_RSS_CTRL           0x030u
#define CAL_REG_RSS_KEY0           0x040u
#define CAL_REG_RSS_KEY(n)         (CAL_REG_RSS_KEY0 + 4u * (unsigned)(n))
#define CAL_REG_RSS_TABLE0         0x080u
#define CAL_REG_RSS_TABLE(n)       (CAL_REG_RSS_TABLE0 + 4u * (unsigned)(n))
#define CAL_REG_CACHE_KEY0         0x100u
#define CAL_REG_CACHE_KEY(n)       (CAL_REG_CACHE_KEY0 + 4u * (unsigned)(n))
#define CAL_REG_RULE_VALUE0        0x200u
#define CAL_REG_RULE_VALUE(n)      (CAL_REG_RULE_VALUE0 + 4u * (unsigned)(n))
#define CAL_REG_RULE_INFO          0x230u
#define CAL_REG_RULE_PRIORITY      0x234u
#define CAL_REG_RULE_ACTION        0x238u
#define CAL_REG_RULE_CMD           0x23Cu
#define CAL_REG_RULE_STATUS        0x240u
#define CAL_REG_UPDATE_CYCLES      0x244u
#define CAL_REG_COUNTER0           0x400u
#define CAL_COUNTER_STRIDE         8u
#define CAL_REG_COUNTER_LO(n)      (CAL_REG_COUNTER0 + CAL_COUNTER_STRIDE * (unsigned)(n))
#define CAL_REG_COUNTER_HI(n)      (CAL_REG_COUNTER_LO(n) + 4u)

/* SIZES */
#define CAL_NUM_PORTS              4u
#define CAL_RSS_KEY_BYTES          40u
#define CAL_RSS_KEY_WORDS          10u
#define CAL_RSS_TABLE_ENTRIES      128u
#define CAL_RSS_TABLE_WORDS        32u
#define CAL_RSS_ENTRIES_PER_WORD   4u
#define CAL_CACHE_KEY_BYTES        45u
#define CAL_CACHE_KEY_WORDS        12u
#define CAL_RULE_VALUE_WORDS       11u
#define CAL_NUM_RULES              4096u
#define CAL_NUM_GROUPS             16u
#define CAL_NUM_COUNTERS           12u

/* ID */
#define CAL_ID_VALUE               0xCA1F0100u
#define CAL_ID_DEVICE_SHIFT        16u
#define CAL_ID_DEVICE_MASK         0xFFFF0000u
#define CAL_ID_MAJOR_SHIFT         8u
#define CAL_ID_MAJOR_MASK          0x0000FF00u
#define CAL_ID_MINOR_SHIFT         0u
#define CAL_ID_MINOR_MASK          0x000000FFu

/* CTRL */
#define CAL_CTRL_ENABLE_SHIFT      0u
#define CAL_CTRL_ENABLE_MASK       0x00000001u
#define CAL_CTRL_CLEAR_SHIFT       1u
#define CAL_CTRL_CLEAR_MASK        0x00000002u  /* write 1 clears every counter, reads 0 */

/* STATUS (read only) */
#define CAL_STATUS_INIT_DONE_SHIFT        0u
#define CAL_STATUS_INIT_DONE_MASK         0x00000001u
#define CAL_STATUS_UPDATE_BUSY_SHIFT      1u
#define CAL_STATUS_UPDATE_BUSY_MASK       0x00000002u
#define CAL_STATUS_RSS_SHADOW_FREE_SHIFT  2u
#define CAL_STATUS_RSS_SHADOW_FREE_MASK   0x00000004u
#define CAL_STATUS_RSS_ACTIVE_BANK_SHIFT  3u
#define CAL_STATUS_RSS_ACTIVE_BANK_MASK   0x00000008u
#define CAL_STATUS_ENGINE_EMPTY_SHIFT     4u
#define CAL_STATUS_ENGINE_EMPTY_MASK      0x00000010u

/* VXLAN_PORT */
#define CAL_VXLAN_PORT_SHIFT       0u
#define CAL_VXLAN_PORT_MASK        0x0000FFFFu
#define CAL_VXLAN_PORT_RESET       4789u

/* PORT_CFG0..3 */
#define CAL_PORT_CFG_PROFILE_SHIFT     0u
#define CAL_PORT_CFG_PROFILE_MASK      0x00000003u
#define CAL_PORT_CFG_RSS_SHIFT         8u
#define CAL_PORT_CFG_RSS_MASK          0x00001F00u
#define CAL_PORT_CFG_RSS_IPV4          0x00000100u
#define CAL_PORT_CFG_RSS_IPV6          0x00000200u
#define CAL_PORT_CFG_RSS_TCP_4TUPLE    0x00000400u
#define CAL_PORT_CFG_RSS_UDP_4TUPLE    0x00000800u
#define CAL_PORT_CFG_RSS_INNER         0x00001000u

/* DEFAULT_ACTION, EXCEPTION_ACTION, RULE_ACTION */
#define CAL_ACTION_SHIFT           0u
#define CAL_ACTION_MASK            0x0000FFFFu

/* FRAG_TIMEOUT (ticks) and FRAG_PRESCALE (cycles per tick minus one) */
#define CAL_FRAG_TIMEOUT_MASK      0x0000FFFFu
#define CAL_FRAG_TIMEOUT_RESET     1000u
#define CAL_FRAG_PRESCALE_MASK     0x0000FFFFu
#define CAL_FRAG_PRESCALE_RESET    383u

/* RSS_CTRL */
#define CAL_RSS_CTRL_COMMIT_SHIFT  0u
#define CAL_RSS_CTRL_COMMIT_MASK   0x00000001u

/* RSS_KEYn and CACHE_KEYn hold key bytes 4n..4n+3, byte 4n in bits 31:24 */
#define CAL_KEY_BYTE_SHIFT(k)      (24u - 8u * ((unsigned)(k) % 4u))

/* RSS_TABLEn holds entries 4n..4n+3, entry 4n+k in bits 8k+6:8k */
#define CAL_RSS_TABLE_ENTRY_SHIFT(k)  (8u * (unsigned)(k))
#define CAL_RSS_TABLE_ENTRY_MASK      0x7Fu

/* RULE_VALUEn holds value bits 32n+31:32n of the key, RULE_VALUE10 only bits 7:0 */
#define CAL_RULE_VALUE_LAST_MASK   0x000000FFu

/* RULE_INFO */
#define CAL_RULE_INFO_INDEX_SHIFT  0u
#define CAL_RULE_INFO_INDEX_MASK   0x00000FFFu
#define CAL_RULE_INFO_GROUP_SHIFT  16u
#define CAL_RULE_INFO_GROUP_MASK   0x000F0000u

/* RULE_PRIORITY */
#define CAL_RULE_PRIORITY_MASK     0x0000FFFFu

/* RULE_CMD */
#define CAL_RULE_CMD_SHIFT         0u
#define CAL_RULE_CMD_MASK          0x00000003u

/* RULE_STATUS (read only) */
#define CAL_RULE_STATUS_CODE_SHIFT 0u
#define CAL_RULE_STATUS_CODE_MASK  0x0000000Fu
#define CAL_RULE_STATUS_BUSY_SHIFT 8u
#define CAL_RULE_STATUS_BUSY_MASK  0x00000100u

/* KEY LAYOUT (bit positions in the 328-bit key, bit 0 in RULE_VALUE0 bit 0) */
#define CAL_KEY_BITS               328u
#define CAL_KEY_TUNNEL_TYPE_LSB    0u   /* 2 bits */
#define CAL_KEY_L3_TYPE_LSB        2u   /* 2 bits */
#define CAL_KEY_PROFILE_LSB        4u   /* 2 bits */
#define CAL_KEY_PORT_LSB           6u   /* 2 bits */
#define CAL_KEY_VNI_LSB            8u   /* 24 bits */
#define CAL_KEY_PROTOCOL_LSB       32u  /* 8 bits */
#define CAL_KEY_DST_PORT_LSB       40u  /* 16 bits */
#define CAL_KEY_SRC_PORT_LSB       56u  /* 16 bits */
#define CAL_KEY_DST_ADDR_LSB       72u  /* 128 bits, IPv4 in the low 32 */
#define CAL_KEY_SRC_ADDR_LSB       200u /* 128 bits, IPv4 in the low 32 */

/* ENCODINGS */
enum cal_profile {
  CAL_PROFILE_OUTER = 0,
  CAL_PROFILE_INNER = 1,
  CAL_PROFILE_L3    = 2,
  CAL_PROFILE_RSVD  = 3  /* behaves as CAL_PROFILE_L3 */
};

enum cal_l3_type {
  CAL_L3_NONE = 0,
  CAL_L3_IPV4 = 1,
  CAL_L3_IPV6 = 2
};

enum cal_tunnel_type {
  CAL_TUNNEL_NONE  = 0,
  CAL_TUNNEL_VXLAN = 1,
  CAL_TUNNEL_NVGRE = 2
};

enum cal_command {
  CAL_CMD_NONE   = 0,
  CAL_CMD_INSERT = 1,
  CAL_CMD_DELETE = 2,
  CAL_CMD_MASK   = 3
};

enum cal_status {
  CAL_STATUS_OK          = 0,
  CAL_STATUS_BUSY        = 1,
  CAL_STATUS_INDEX_USED  = 2,
  CAL_STATUS_INDEX_FREE  = 3,
  CAL_STATUS_DUPLICATE   = 4,
  CAL_STATUS_TABLE_FULL  = 5,
  CAL_STATUS_GROUP_BUSY  = 6,
  CAL_STATUS_BAD_COMMAND = 7
};

/* Result exception codes, the lowest nonzero code wins */
enum cal_exception {
  CAL_EXC_NONE            = 0,
  CAL_EXC_MAC_ERROR       = 1,
  CAL_EXC_TRUNCATED       = 2,
  CAL_EXC_BAD_IP          = 3,
  CAL_EXC_L4_BEYOND       = 4,
  CAL_EXC_UNSUPPORTED     = 5,
  CAL_EXC_FRAG_OVERLAP    = 6,
  CAL_EXC_FRAG_RANGE_FULL = 7,
  CAL_EXC_FRAG_SET_FULL   = 8,
  CAL_EXC_FRAG_PARK_FULL  = 9,
  CAL_EXC_FRAG_TIMEOUT    = 10
};

/* COUNTERn_LO and COUNTERn_HI
 * Read LO first. The LO read latches bits [63:32], and the HI read returns that latch, so the
 * pair is one 64-bit count. Both words are writable to preload a counter.
 */
#define CAL_COUNTER_WIDTH          64u

/* Counter index */
enum cal_counter {
  CAL_COUNT_HIT          = 0,
  CAL_COUNT_MISS         = 1,
  CAL_COUNT_MERGE        = 2,
  CAL_COUNT_FILL         = 3,
  CAL_COUNT_EVICT        = 4,
  CAL_COUNT_EXCEPTION    = 5,
  CAL_COUNT_FRAG_TIMEOUT = 6,
  CAL_COUNT_HEADER       = 7,
  CAL_COUNT_RESULT       = 8,
  CAL_COUNT_SEARCH       = 9,
  CAL_COUNT_PROBE        = 10,
  CAL_COUNT_STALL        = 11
};

#endif /* CAL_FCE_REGS_H */
