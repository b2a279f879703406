#ifndef GEC_PSS_REGS_H
#define GEC_PSS_REGS_H

/* register offsets, bytes from the base of the 4 KiB window */
#define GEC_PSS_REG_ID                 0x000u
#define GEC_PSS_REG_VERSION            0x004u
#define GEC_PSS_REG_CTRL               0x008u
#define GEC_PSS_REG_COMMIT             0x00Cu
#define GEC_PSS_REG_STATUS             0x010u
#define GEC_PSS_REG_IRQ_STATUS         0x014u
#define GEC_PSS_REG_IRQ_ENABLE         0x018u
#define GEC_PSS_REG_STAT_LO(k)         (0x100u + 8u * (unsigned)(k))
#define GEC_PSS_REG_STAT_HI(k)         (0x104u + 8u * (unsigned)(k))
#define GEC_PSS_REG_SIG_COUNT_LO(i)    (0x200u + 8u * (unsigned)(i))
#define GEC_PSS_REG_SIG_COUNT_HI(i)    (0x204u + 8u * (unsigned)(i))
#define GEC_PSS_REG_SIG(i, w)          (0x800u + 0x40u * (unsigned)(i) + 4u * (unsigned)(w))

/* sizes */
#define GEC_PSS_SIG_NUM                32u
#define GEC_PSS_SIG_BYTES              16u
#define GEC_PSS_SCAN_BYTES             16384u
#define GEC_PSS_COUNTER_BITS           48u

/* fixed values */
#define GEC_PSS_ID_VALUE               0x50535331u
#define GEC_PSS_VERSION_VALUE          0x00010000u

/* CTRL, STATS_CLEAR is write only */
#define GEC_PSS_CTRL_SCAN_ENABLE       (1u << 0)
#define GEC_PSS_CTRL_STATS_CLEAR       (1u << 1)

/* COMMIT, write only */
#define GEC_PSS_COMMIT_REQUEST         (1u << 0)

/* STATUS */
#define GEC_PSS_STATUS_COMMIT_PENDING  (1u << 0)
#define GEC_PSS_STATUS_EPOCH_SHIFT     8u
#define GEC_PSS_STATUS_EPOCH_MASK      0x0000FF00u

/* table words of one signature */
#define GEC_PSS_SIG_WORDS              16u
#define GEC_PSS_SIG_WORD_VALUE(n)      (0u + (unsigned)(n))
#define GEC_PSS_SIG_WORD_MASK(n)       (4u + (unsigned)(n))
#define GEC_PSS_SIG_WORD_CTRL          8u
#define GEC_PSS_SIG_WORD_WINDOW        9u

/* value and mask words, byte slot s in word s / 4 at bit 8 * (s % 4) */
#define GEC_PSS_SIG_SLOT_WORD(s)       ((unsigned)(s) / 4u)
#define GEC_PSS_SIG_SLOT_SHIFT(s)      (8u * ((unsigned)(s) % 4u))

/* signature CTRL word, the last byte is in slot 15 */
#define GEC_PSS_SIG_CTRL_ENABLE        (1u << 0)
#define GEC_PSS_SIG_CTRL_NOCASE        (1u << 1)
#define GEC_PSS_SIG_CTRL_LEN_SHIFT     8u
#define GEC_PSS_SIG_CTRL_LEN_MASK      0x00000F00u
#define GEC_PSS_SIG_CTRL_LEN(n) \
  ((((unsigned)(n) - 1u) << GEC_PSS_SIG_CTRL_LEN_SHIFT) & GEC_PSS_SIG_CTRL_LEN_MASK)

/* signature WINDOW word, first and last start offset */
#define GEC_PSS_SIG_WINDOW_START_SHIFT 0u
#define GEC_PSS_SIG_WINDOW_START_MASK  0x00003FFFu
#define GEC_PSS_SIG_WINDOW_END_SHIFT   16u
#define GEC_PSS_SIG_WINDOW_END_MASK    0x3FFF0000u
#define GEC_PSS_SIG_WINDOW(start, end) \
  ((((unsigned)(start) << GEC_PSS_SIG_WINDOW_START_SHIFT) & GEC_PSS_SIG_WINDOW_START_MASK) | \
   (((unsigned)(end) << GEC_PSS_SIG_WINDOW_END_SHIFT) & GEC_PSS_SIG_WINDOW_END_MASK))

/* statistics */
#define GEC_PSS_STAT_FRAMES            0u
#define GEC_PSS_STAT_MATCHED           1u
#define GEC_PSS_STAT_LOST              2u
#define GEC_PSS_STAT_BUS_ERR           3u
#define GEC_PSS_STAT_DISCARD           4u
#define GEC_PSS_STAT_MAC_ERR           5u
#define GEC_PSS_STAT_NUM               6u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define GEC_PSS_IRQ_COMMIT_DONE        (1u << 0)
#define GEC_PSS_IRQ_REFUSED            (1u << 1)
#define GEC_PSS_IRQ_LOST               (1u << 2)
#define GEC_PSS_IRQ_BUS_ERR            (1u << 3)
#define GEC_PSS_IRQ_DISCARD            (1u << 4)

/* result, 128 bits, four slots per stream beat */
#define GEC_PSS_RESULT_BYTES           16u
#define GEC_PSS_RESULT_SLOTS           4u
#define GEC_PSS_RESULT_SEQ_LSB         0u
#define GEC_PSS_RESULT_SEQ_W           16u
#define GEC_PSS_RESULT_HANDLE_LSB      16u
#define GEC_PSS_RESULT_HANDLE_W        16u
#define GEC_PSS_RESULT_LENGTH_LSB      32u
#define GEC_PSS_RESULT_LENGTH_W        15u
#define GEC_PSS_RESULT_FOUND_BIT       47u
#define GEC_PSS_RESULT_MATCH_LSB       48u
#define GEC_PSS_RESULT_MATCH_W         32u
#define GEC_PSS_RESULT_FIRST_SIG_LSB   80u
#define GEC_PSS_RESULT_FIRST_SIG_W     5u
#define GEC_PSS_RESULT_FIRST_END_LSB   88u
#define GEC_PSS_RESULT_FIRST_END_W     14u
#define GEC_PSS_RESULT_EPOCH_LSB       104u
#define GEC_PSS_RESULT_EPOCH_W         8u
#define GEC_PSS_RESULT_MAC_ERR_BIT     112u
#define GEC_PSS_RESULT_BUS_ERR_BIT     113u
#define GEC_PSS_RESULT_OVERSIZE_BIT    114u
#define GEC_PSS_RESULT_TIMEOUT_BIT     115u
#define GEC_PSS_RESULT_SCANNED_BIT     116u

#endif
