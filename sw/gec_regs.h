#ifndef GEC_REGS_H
#define GEC_REGS_H

/* register offsets, bytes from the base of the 4 KiB window */
#define GEC_REG_ID                0x000u
#define GEC_REG_VERSION           0x004u
#define GEC_REG_CTRL              0x008u
#define GEC_REG_STATUS            0x00Cu
#define GEC_REG_CMD               0x010u
#define GEC_REG_IRQ_STATUS        0x014u
#define GEC_REG_IRQ_ENABLE        0x018u
#define GEC_REG_DATA(i)           (0x100u + 4u * (unsigned)(i))
#define GEC_REG_RDATA(i)          (0x200u + 4u * (unsigned)(i))
#define GEC_REG_STAT_LO(k)        (0x300u + 8u * (unsigned)(k))
#define GEC_REG_STAT_HI(k)        (0x304u + 8u * (unsigned)(k))

#define GEC_DATA_WORDS            33u

/* fixed values */
#define GEC_ID_VALUE              0x47454331u
#define GEC_VERSION_VALUE         0x00010000u

/* CTRL, write only */
#define GEC_CTRL_STATS_CLEAR      (1u << 0)

/* STATUS */
#define GEC_STATUS_BUSY           (1u << 0)

/* CMD */
#define GEC_CMD_TABLE_SHIFT       0u
#define GEC_CMD_TABLE_MASK        0x0000000Fu
#define GEC_CMD_OP_SHIFT          4u
#define GEC_CMD_OP_MASK           0x00000030u
#define GEC_CMD_ADDR_SHIFT        8u
#define GEC_CMD_ADDR_MASK         0x000FFF00u
#define GEC_CMD(table, op, addr) \
  ((((unsigned)(table) << GEC_CMD_TABLE_SHIFT) & GEC_CMD_TABLE_MASK) | \
   (((unsigned)(op) << GEC_CMD_OP_SHIFT) & GEC_CMD_OP_MASK) | \
   (((unsigned)(addr) << GEC_CMD_ADDR_SHIFT) & GEC_CMD_ADDR_MASK))

/* command ops */
#define GEC_OP_READ               0u
#define GEC_OP_WRITE              1u
#define GEC_OP_READ_CLEAR         2u

/* table ids */
#define GEC_TBL_START             0u
#define GEC_TBL_JUMP              1u
#define GEC_TBL_UCODE             2u
#define GEC_TBL_CRIT              3u
#define GEC_TBL_RULE              4u
#define GEC_TBL_ACTION            5u
#define GEC_TBL_DEFAULT           6u
#define GEC_TBL_COUNTER           7u

/* table entries */
#define GEC_TBL_START_ENTRIES     1u
#define GEC_TBL_JUMP_ENTRIES      128u
#define GEC_TBL_UCODE_ENTRIES     64u
#define GEC_TBL_CRIT_ENTRIES      512u
#define GEC_TBL_RULE_ENTRIES      256u
#define GEC_TBL_ACTION_ENTRIES    256u
#define GEC_TBL_DEFAULT_ENTRIES   1u
#define GEC_TBL_COUNTER_ENTRIES   256u

/* entry widths in bits, entry bit n is bit n % 32 of DATA[n / 32] */
#define GEC_START_BITS            6u
#define GEC_JUMP_BITS             55u
#define GEC_UCODE_BITS            119u
#define GEC_CRIT_BITS             65u
#define GEC_RULE_BITS             1025u
#define GEC_ACTION_ENTRY_BITS     65u
#define GEC_DEFAULT_BITS          64u
#define GEC_COUNTER_BITS          128u

/* criteria address, container bank and entry */
#define GEC_CRIT_PER_BANK         32u
#define GEC_CRIT_ADDR(bank, j)    (32u * (unsigned)(bank) + (unsigned)(j))

/* entry field positions, lowest bit and width */
#define GEC_START_IDX_LSB         0u
#define GEC_START_IDX_W           6u

#define GEC_JUMP_VALUE_LSB        0u
#define GEC_JUMP_VALUE_W          16u
#define GEC_JUMP_STATE_LSB        16u
#define GEC_JUMP_STATE_W          8u
#define GEC_JUMP_MASK_LSB         24u
#define GEC_JUMP_MASK_W           24u
#define GEC_JUMP_NEXT_LSB         48u
#define GEC_JUMP_NEXT_W           6u
#define GEC_JUMP_VALID_BIT        54u

#define GEC_UCODE_FIELD_NUM       4u
#define GEC_UCODE_FIELD_LSB(f)    (13u * (unsigned)(f))
#define GEC_UCODE_FIELD_W         13u
#define GEC_FIELD_CONT_LSB        0u
#define GEC_FIELD_CONT_W          4u
#define GEC_FIELD_OFF_LSB         4u
#define GEC_FIELD_OFF_W           6u
#define GEC_FIELD_SIZE_LSB        10u
#define GEC_FIELD_SIZE_W          2u
#define GEC_FIELD_EN_BIT          12u
#define GEC_UCODE_LEN_BIAS_LSB    52u
#define GEC_UCODE_LEN_BIAS_W      8u
#define GEC_UCODE_LEN_SCALE_LSB   60u
#define GEC_UCODE_LEN_SCALE_W     4u
#define GEC_UCODE_LEN_SHIFT_LSB   64u
#define GEC_UCODE_LEN_SHIFT_W     3u
#define GEC_UCODE_LEN_MASK_LSB    67u
#define GEC_UCODE_LEN_MASK_W      8u
#define GEC_UCODE_LEN_OFF_LSB     75u
#define GEC_UCODE_LEN_OFF_W       6u
#define GEC_UCODE_KEY_MASK_LO_LSB 81u
#define GEC_UCODE_KEY_MASK_LO_W   8u
#define GEC_UCODE_KEY_OFF_LO_LSB  89u
#define GEC_UCODE_KEY_OFF_LO_W    6u
#define GEC_UCODE_KEY_MASK_HI_LSB 95u
#define GEC_UCODE_KEY_MASK_HI_W   8u
#define GEC_UCODE_KEY_OFF_HI_LSB  103u
#define GEC_UCODE_KEY_OFF_HI_W    6u
#define GEC_UCODE_LAST_BIT        109u
#define GEC_UCODE_STATE_LSB       110u
#define GEC_UCODE_STATE_W         8u
#define GEC_UCODE_VALID_BIT       118u

#define GEC_CRIT_VALUE_LSB        0u
#define GEC_CRIT_MASK_LSB         32u
#define GEC_CRIT_VALID_BIT        64u

#define GEC_RULE_VALUE_LSB        0u
#define GEC_RULE_MASK_LSB         512u
#define GEC_RULE_VALID_BIT        1024u

#define GEC_ACTION_VALID_BIT      64u

#define GEC_COUNTER_PACKETS_LSB   0u
#define GEC_COUNTER_PACKETS_W     48u
#define GEC_COUNTER_BYTES_LSB     64u
#define GEC_COUNTER_BYTES_W       64u

/* action entry, 64 bits */
#define GEC_ACT_PORT_MASK_LSB     0u
#define GEC_ACT_PORT_MASK_W       32u
#define GEC_ACT_SLICE_LEN_LSB     32u
#define GEC_ACT_SLICE_LEN_W       14u
#define GEC_ACT_QUEUE_LSB         46u
#define GEC_ACT_QUEUE_W           8u
#define GEC_ACT_FLAGS_LSB         54u
#define GEC_ACT_FLAGS_W           8u

/* statistics */
#define GEC_STAT_FRAMES_IN        0u
#define GEC_STAT_DESC_OUT         1u
#define GEC_STAT_CLASSIFIED       2u
#define GEC_STAT_NO_RULE          3u
#define GEC_STAT_BYPASS_QFULL     4u
#define GEC_STAT_BYPASS_AGE       5u
#define GEC_STAT_DEMOTED          6u
#define GEC_STAT_LOST             7u
#define GEC_STAT_EXC_OVERRUN      8u
#define GEC_STAT_EXC_TRUNC        9u
#define GEC_STAT_EXC_ZERO         10u
#define GEC_STAT_EXC_LAYERS       11u
#define GEC_STAT_DISCARD          12u
#define GEC_STAT_MAC_ERR          13u
#define GEC_STAT_OVERSIZE         14u
#define GEC_STAT_NUM              15u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define GEC_IRQ_CMD_DONE          (1u << 0)
#define GEC_IRQ_CMD_REFUSED       (1u << 1)
#define GEC_IRQ_LOST              (1u << 2)
#define GEC_IRQ_DEMOTED           (1u << 3)
#define GEC_IRQ_BYPASS            (1u << 4)
#define GEC_IRQ_DISCARD           (1u << 5)
#define GEC_IRQ_BUS_ERROR         (1u << 6)

/* descriptor, 256 bits, four slots per stream beat */
#define GEC_DESC_BYTES            32u
#define GEC_DESC_SLOTS            4u
#define GEC_DESC_HANDLE_LSB       0u
#define GEC_DESC_HANDLE_W         16u
#define GEC_DESC_SEQ_LSB          16u
#define GEC_DESC_SEQ_W            16u
#define GEC_DESC_LENGTH_LSB       32u
#define GEC_DESC_LENGTH_W         14u
#define GEC_DESC_CLASSIFIED_BIT   46u
#define GEC_DESC_RULE_HIT_BIT     47u
#define GEC_DESC_RULE_LSB         48u
#define GEC_DESC_RULE_W           8u
#define GEC_DESC_CAUSE_LSB        56u
#define GEC_DESC_CAUSE_W          2u
#define GEC_DESC_MAC_ERR_BIT      58u
#define GEC_DESC_OVERSIZE_BIT     59u
#define GEC_DESC_OVERRUN_BIT      60u
#define GEC_DESC_TRUNC_BIT        61u
#define GEC_DESC_ZERO_LEN_BIT     62u
#define GEC_DESC_LAYERS_BIT       63u
#define GEC_DESC_ACTION_LSB       64u
#define GEC_DESC_ACTION_W         64u
#define GEC_DESC_LAYER_CNT_LSB    128u
#define GEC_DESC_LAYER_CNT_W      4u
#define GEC_DESC_LANE_BIT         132u
#define GEC_DESC_LAYER_OFF_NUM    10u
#define GEC_DESC_LAYER_OFF_LSB(k) (136u + 8u * (unsigned)(k))
#define GEC_DESC_LAYER_OFF_W      8u

/* descriptor cause */
#define GEC_CAUSE_CLASSIFIED      0u
#define GEC_CAUSE_QUEUE_FULL      1u
#define GEC_CAUSE_AGE_LIMIT       2u
#define GEC_CAUSE_DEMOTED         3u

#endif
