/* Albany-PTR register map, field masks, codes and record layouts. */
#ifndef PRG_REGS_H
#define PRG_REGS_H

/* REGISTER OFFSETS */
#define PRG_ID_OFFSET                0x000u
#define PRG_CONFIG_OFFSET            0x004u
#define PRG_STATUS_OFFSET            0x008u
#define PRG_CONTROL_OFFSET           0x00Cu
#define PRG_ACCOUNT_KILL_LO_OFFSET   0x010u
#define PRG_ACCOUNT_KILL_HI_OFFSET   0x014u
#define PRG_WINDOW_LENGTH_OFFSET     0x018u
#define PRG_GLOBAL_RATE_OFFSET       0x01Cu
#define PRG_COMMIT_OFFSET            0x020u
#define PRG_COUNTER_CLEAR_OFFSET     0x024u
#define PRG_TIME_LO_OFFSET           0x030u
#define PRG_TIME_HI_OFFSET           0x034u
#define PRG_WINDOW_LO_OFFSET         0x038u
#define PRG_WINDOW_HI_OFFSET         0x03Cu
#define PRG_INST_DATA0_OFFSET        0x040u
#define PRG_INST_DATA1_OFFSET        0x044u
#define PRG_INST_DATA2_OFFSET        0x048u
#define PRG_INST_DATA3_OFFSET        0x04Cu
#define PRG_INST_DATA4_OFFSET        0x050u
#define PRG_INST_DATA5_OFFSET        0x054u
#define PRG_INST_WRITE_OFFSET        0x058u
#define PRG_ACCT_DATA0_OFFSET        0x060u
#define PRG_ACCT_DATA1_OFFSET        0x064u
#define PRG_ACCT_DATA2_OFFSET        0x068u
#define PRG_ACCT_WRITE_OFFSET        0x06Cu
#define PRG_REF_PRICE_OFFSET         0x070u
#define PRG_REF_FLAGS_OFFSET         0x074u
#define PRG_REF_WRITE_OFFSET         0x078u
#define PRG_LEDGER_KEY_OFFSET        0x080u
#define PRG_LEDGER_READ_OFFSET       0x084u
#define PRG_LEDGER_WRITE_OFFSET      0x088u
#define PRG_DEBUG_STATUS_OFFSET      0x08Cu
#define PRG_LEDGER_DATA0_OFFSET      0x090u
#define PRG_LEDGER_DATA1_OFFSET      0x094u
#define PRG_LEDGER_DATA2_OFFSET      0x098u
#define PRG_LEDGER_DATA3_OFFSET      0x09Cu
#define PRG_LEDGER_DATA4_OFFSET      0x0A0u
#define PRG_LEDGER_DATA5_OFFSET      0x0A4u
#define PRG_OOT_SET_OFFSET           0x0B0u
#define PRG_OOT_READ_OFFSET          0x0B4u
#define PRG_OOT_DATA_OFFSET          0x100u
#define PRG_FORWARDED_OFFSET         0x200u
#define PRG_REJECTED_OFFSET          0x200u
#define PRG_REPORTS_OFFSET           0x280u
#define PRG_UNKNOWN_TOKEN_OFFSET     0x2A0u
#define PRG_OVERFILL_OFFSET          0x2A4u
#define PRG_FILL_MISMATCH_OFFSET     0x2A8u
#define PRG_MALFORMED_REPORT_OFFSET  0x2ACu

/* Word of one open-order way, and counters by reason code or report type */
#define PRG_OOT_WAYS                 4u
#define PRG_OOT_WAY_WORDS            4u
#define PRG_OOT_DATA_WORD_OFFSET(way, word) \
  (PRG_OOT_DATA_OFFSET + 16u * (unsigned)(way) + 4u * (unsigned)(word))
#define PRG_REJECTED_CODE_OFFSET(code) (PRG_REJECTED_OFFSET + 4u * (unsigned)(code))
#define PRG_REPORTS_TYPE_OFFSET(type)  (PRG_REPORTS_OFFSET + 4u * (unsigned)(type))

#define PRG_ID_VALUE                 0x50524711u
#define PRG_WINDOW_LENGTH_RESET      36000u
#define PRG_COUNTER_MAX              0xFFFFFFFFu

/* ID */
#define PRG_ID_PATCH_SHIFT                 0u
#define PRG_ID_PATCH_MASK                  0x00000003u
#define PRG_ID_MINOR_SHIFT                 2u
#define PRG_ID_MINOR_MASK                  0x0000000Cu
#define PRG_ID_MAJOR_SHIFT                 4u
#define PRG_ID_MAJOR_MASK                  0x000000F0u
#define PRG_ID_MAGIC_SHIFT                 8u
#define PRG_ID_MAGIC_MASK                  0xFFFFFF00u
#define PRG_ID_MAGIC                       0x505247u

/* Command registers take 32-bit stores only; a narrower store answers SLVERR */
#define PRG_COMMAND_WSTRB                  0xFu

/* CONFIG */
#define PRG_CONFIG_ACCOUNTS_LOG2_SHIFT     0u
#define PRG_CONFIG_ACCOUNTS_LOG2_MASK      0x000000FFu
#define PRG_CONFIG_INSTRUMENTS_LOG2_SHIFT  8u
#define PRG_CONFIG_INSTRUMENTS_LOG2_MASK   0x0000FF00u
#define PRG_CONFIG_OPEN_ORDERS_LOG2_SHIFT  16u
#define PRG_CONFIG_OPEN_ORDERS_LOG2_MASK   0x00FF0000u

/* STATUS */
#define PRG_STATUS_INIT_DONE_SHIFT         0u
#define PRG_STATUS_INIT_DONE_MASK          0x00000001u
#define PRG_STATUS_COMMIT_BUSY_SHIFT       1u
#define PRG_STATUS_COMMIT_BUSY_MASK        0x00000002u
#define PRG_STATUS_ACTIVE_BANK_SHIFT       2u
#define PRG_STATUS_ACTIVE_BANK_MASK        0x00000004u
#define PRG_STATUS_KILL_ACTIVE_SHIFT       3u
#define PRG_STATUS_KILL_ACTIVE_MASK        0x00000008u
#define PRG_STATUS_SATURATION_SEEN_SHIFT   4u
#define PRG_STATUS_SATURATION_SEEN_MASK    0x00000010u

/* CONTROL */
#define PRG_CONTROL_KILL_SHIFT             0u
#define PRG_CONTROL_KILL_MASK              0x00000001u

/* GLOBAL_RATE and ACCT_DATA2 */
#define PRG_RATE_DEPTH_SHIFT               0u
#define PRG_RATE_DEPTH_MASK                0x0000FFFFu
#define PRG_RATE_REFILL_SHIFT              16u
#define PRG_RATE_REFILL_MASK               0xFFFF0000u

/* Upper 16 bits of a 48-bit value (INST_DATA3, INST_DATA5, LEDGER_DATA1, 3, 5) */
#define PRG_HIGH_WORD_SHIFT                0u
#define PRG_HIGH_WORD_MASK                 0x0000FFFFu

/* INST_WRITE, ACCT_WRITE, REF_WRITE */
#define PRG_INST_WRITE_INDEX_SHIFT         0u
#define PRG_INST_WRITE_INDEX_MASK          0x0000FFFFu
#define PRG_ACCT_WRITE_INDEX_SHIFT         0u
#define PRG_ACCT_WRITE_INDEX_MASK          0x000000FFu
#define PRG_REF_WRITE_INDEX_SHIFT          0u
#define PRG_REF_WRITE_INDEX_MASK           0x0000FFFFu

/* REF_FLAGS */
#define PRG_REF_FLAGS_VALID_SHIFT          0u
#define PRG_REF_FLAGS_VALID_MASK           0x00000001u
#define PRG_REF_FLAGS_HALT_SHIFT           1u
#define PRG_REF_FLAGS_HALT_MASK            0x00000002u

/* LEDGER_KEY */
#define PRG_LEDGER_KEY_INSTRUMENT_SHIFT    0u
#define PRG_LEDGER_KEY_INSTRUMENT_MASK     0x0000FFFFu
#define PRG_LEDGER_KEY_ACCOUNT_SHIFT       16u
#define PRG_LEDGER_KEY_ACCOUNT_MASK        0x00FF0000u

/* DEBUG_STATUS */
#define PRG_DEBUG_STATUS_LEDGER_DONE_SHIFT 0u
#define PRG_DEBUG_STATUS_LEDGER_DONE_MASK  0x00000001u
#define PRG_DEBUG_STATUS_OOT_DONE_SHIFT    1u
#define PRG_DEBUG_STATUS_OOT_DONE_MASK     0x00000002u

/* LEDGER_DATA1 */
#define PRG_LEDGER_DATA1_POSITION_HI_SHIFT 0u
#define PRG_LEDGER_DATA1_POSITION_HI_MASK  0x0000FFFFu
#define PRG_LEDGER_DATA1_SATURATED_SHIFT   31u
#define PRG_LEDGER_DATA1_SATURATED_MASK    0x80000000u

/* Word 0 of an open-order way; word 1 holds the instrument, 2 the leaves, 3 the filled */
#define PRG_OOT_WORD0_TOKEN_SHIFT          0u
#define PRG_OOT_WORD0_TOKEN_MASK           0x0000FFFFu
#define PRG_OOT_WORD0_ACCOUNT_SHIFT        16u
#define PRG_OOT_WORD0_ACCOUNT_MASK         0x00FF0000u
#define PRG_OOT_WORD0_SELL_SHIFT           29u
#define PRG_OOT_WORD0_SELL_MASK            0x20000000u
#define PRG_OOT_WORD0_ACKED_SHIFT          30u
#define PRG_OOT_WORD0_ACKED_MASK           0x40000000u
#define PRG_OOT_WORD0_VALID_SHIFT          31u
#define PRG_OOT_WORD0_VALID_MASK           0x80000000u
#define PRG_OOT_WORD1_INSTRUMENT_SHIFT     0u
#define PRG_OOT_WORD1_INSTRUMENT_MASK      0x0000FFFFu
#define PRG_OOT_WORD_INSTRUMENT            1u
#define PRG_OOT_WORD_LEAVES                2u
#define PRG_OOT_WORD_FILLED                3u

/* REJECT REASONS */
#define PRG_REASON_NONE                    0u
#define PRG_REASON_FRAMING                 1u
#define PRG_REASON_VERSION                 2u
#define PRG_REASON_LENGTH                  3u
#define PRG_REASON_ACCOUNT                 4u
#define PRG_REASON_INSTRUMENT              5u
#define PRG_REASON_SIDE                    6u
#define PRG_REASON_ZERO_QUANTITY           7u
#define PRG_REASON_KILL                    8u
#define PRG_REASON_ACCOUNT_KILL            9u
#define PRG_REASON_HALT                    10u
#define PRG_REASON_NO_REFERENCE            11u
#define PRG_REASON_COLLAR                  12u
#define PRG_REASON_MAX_QUANTITY            13u
#define PRG_REASON_MAX_NOTIONAL            14u
#define PRG_REASON_DUPLICATE_TOKEN         15u
#define PRG_REASON_OOT_FULL                16u
#define PRG_REASON_LEDGER_SATURATED        17u
#define PRG_REASON_LONG_LIMIT              18u
#define PRG_REASON_SHORT_LIMIT             19u
#define PRG_REASON_ACCOUNT_RATE            20u
#define PRG_REASON_GLOBAL_RATE             21u
#define PRG_REASON_COUNT                   22u

/* REPORT TYPES */
#define PRG_REPORT_ACK                     1u
#define PRG_REPORT_PARTIAL                 2u
#define PRG_REPORT_FILL                    3u
#define PRG_REPORT_CANCEL                  4u
#define PRG_REPORT_REJECT                  5u

/* RECORDS, BYTE OFFSETS, LITTLE-ENDIAN */
#define PRG_RECORD_VERSION                 0x01u
#define PRG_SIDE_BUY                       0u
#define PRG_SIDE_SELL                      1u

#define PRG_ORDER_BYTES                    64u
#define PRG_ORDER_VERSION_OFFSET           0u
#define PRG_ORDER_LENGTH_OFFSET            1u
#define PRG_ORDER_SIDE_OFFSET              2u
#define PRG_ORDER_ACCOUNT_OFFSET           3u
#define PRG_ORDER_INSTRUMENT_OFFSET        4u
#define PRG_ORDER_TOKEN_OFFSET             6u
#define PRG_ORDER_QUANTITY_OFFSET          8u
#define PRG_ORDER_PRICE_OFFSET             12u

#define PRG_REPORT_BYTES                   32u
#define PRG_REPORT_VERSION_OFFSET          0u
#define PRG_REPORT_LENGTH_OFFSET           1u
#define PRG_REPORT_TYPE_OFFSET             2u
#define PRG_REPORT_RESERVED_OFFSET         3u
#define PRG_REPORT_TOKEN_OFFSET            6u
#define PRG_REPORT_FILL_QUANTITY_OFFSET    8u
#define PRG_REPORT_FILL_PRICE_OFFSET       12u

/* A reject is beat 0 of the order with the reason code in the length byte */
#define PRG_REJECT_BYTES                   16u
#define PRG_REJECT_REASON_OFFSET           1u

#endif /* PRG_REGS_H */
