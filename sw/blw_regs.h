/* Billow-CI register map: byte offsets from the APB base, fields as shift and mask */

#ifndef BLW_REGS_H
#define BLW_REGS_H

/* Register offsets */
#define BLW_ID                      0x000u
#define BLW_CTRL                    0x004u
#define BLW_STATUS                  0x008u
#define BLW_IRQ_STATUS              0x00Cu
#define BLW_IRQ_ENABLE              0x010u
#define BLW_FAULT_STATUS            0x014u
#define BLW_FAULT_CLEAR             0x018u
#define BLW_MAP_COMMIT              0x01Cu
#define BLW_MAP_STATUS              0x020u
#define BLW_ELEC_DISABLE            0x024u
#define BLW_ELEC_AUTO_DISABLE       0x028u
#define BLW_WDOG_LOAD               0x02Cu
#define BLW_WDOG_KICK               0x030u
#define BLW_TIMESTAMP               0x034u
#define BLW_FRAME_COUNT             0x038u
#define BLW_COEF_ADDR               0x040u
#define BLW_COEF_DATA               0x044u
#define BLW_STREAM_SEL0             0x048u
#define BLW_STREAM_SEL1             0x04Cu
#define BLW_EVENT_COUNT             0x050u
#define BLW_EVENT_TIME              0x054u
#define BLW_EVENT_DATA              0x058u
#define BLW_FAULT_TIME(f)           (0x060u + 4u * (unsigned)(f))
#define BLW_LINK_STATUS             0x080u
#define BLW_CMD_PUSH                0x084u
#define BLW_CMD_STATUS              0x088u
#define BLW_SCRUB_CTRL              0x08Cu
#define BLW_SCRUB_STATUS            0x090u
#define BLW_BIN_CTRL                0x0A0u
#define BLW_BIN_TIMING              0x0A4u
#define BLW_BIN_STATUS              0x0A8u
#define BLW_BIN_SHARED_COUNT        0x0ACu
#define BLW_BIN_MAIL_TX             0x0B0u
#define BLW_BIN_MAIL_RX             0x0B4u
#define BLW_BIN_MAIL_STATUS         0x0B8u
#define BLW_BIN_COMMIT_SLOT         0x0BCu
#define BLW_BIN_COMMIT_CTRL         0x0C0u
#define BLW_AC_CTRL                 0x0D0u
#define BLW_AC_VOLUME               0x0D4u
#define BLW_AC_STATUS               0x0D8u
#define BLW_AC_FAULT                0x0DCu
#define BLW_AFC_TAP_ADDR            0x0E0u
#define BLW_AFC_TAP_DATA            0x0E4u
#define BLW_AC_COUNTS               0x0E8u
#define BLW_IMPEDANCE(e)            (0x100u + 4u * (unsigned)(e))
#define BLW_MAP_STAGING(i)          (0x200u + 4u * (unsigned)(i))
#define BLW_MAP_ACTIVE(i)           (0x400u + 4u * (unsigned)(i))

/* Values */
#define BLW_ID_VALUE                0x424C5731u
#define BLW_COMMIT_KEY              0x434D4954u
#define BLW_KICK_KEY                0x4B49434Bu
#define BLW_MAP_WORDS               128u
#define BLW_NUM_ELECTRODES          24u
#define BLW_NUM_CHANNELS            24u
#define BLW_NUM_FAULTS              6u
#define BLW_EVENT_LOG_DEPTH         32u
#define BLW_CMD_QUEUE_DEPTH         4u

/* CTRL */
#define BLW_CTRL_RUN                (1u << 0)
#define BLW_CTRL_HOST_MUTE          (1u << 1)
#define BLW_CTRL_SOFT_RESET         (1u << 2)
#define BLW_CTRL_IMP_AUTO_DISABLE   (1u << 3)
#define BLW_CTRL_WDOG_ENABLE        (1u << 4)

/* STATUS */
#define BLW_STATUS_MAP_VALID        (1u << 0)
#define BLW_STATUS_SWAP_PENDING     (1u << 1)
#define BLW_STATUS_MUTED            (1u << 2)
#define BLW_STATUS_LINK_LOCKED      (1u << 3)
#define BLW_STATUS_INIT_BUSY        (1u << 4)
#define BLW_STATUS_CMD_WAITING      (1u << 5)
#define BLW_STATUS_RELEASE_ARMED    (1u << 6)
#define BLW_STATUS_ACTIVE_BANK      (1u << 7)
#define BLW_STATUS_PLAYOUT_BANK     (1u << 8)
#define BLW_STATUS_CHECK_BUSY       (1u << 9)

/* IRQ_STATUS and IRQ_ENABLE */
#define BLW_IRQ_EVENT               (1u << 0)
#define BLW_IRQ_FAULT               (1u << 1)
#define BLW_IRQ_MAP_DONE            (1u << 2)
#define BLW_IRQ_WDOG                (1u << 3)
#define BLW_IRQ_CMD_DONE            (1u << 4)
#define BLW_IRQ_LINK_CHANGE         (1u << 5)
#define BLW_IRQ_IMP_REPORT          (1u << 6)
#define BLW_IRQ_BIN_CHANGE          (1u << 7)
#define BLW_IRQ_MAIL_RX             (1u << 8)
#define BLW_IRQ_MAIL_TX_DONE        (1u << 9)
#define BLW_IRQ_TIMED_DONE          (1u << 10)
#define BLW_IRQ_AC_FAULT            (1u << 11)
#define BLW_IRQ_AC_EVENT            (1u << 12)

/* Fault classes: FAULT_STATUS and FAULT_CLEAR bits, FAULT_TIME index */
#define BLW_FAULT_RAM_DED           0u
#define BLW_FAULT_MAP_CRC           1u
#define BLW_FAULT_LOUDNESS          2u
#define BLW_FAULT_FRAMER            3u
#define BLW_FAULT_WATCHDOG          4u
#define BLW_FAULT_LINK_LOSS         5u

/* MAP_STATUS */
#define BLW_MAP_STATUS_CHECK_BUSY         (1u << 0)
#define BLW_MAP_STATUS_LAST_ACCEPTED      (1u << 1)
#define BLW_MAP_STATUS_LAST_REASON_SHIFT  2u
#define BLW_MAP_STATUS_LAST_REASON_MASK   (0x1Fu << 2)
#define BLW_MAP_STATUS_REASON_INDEX_SHIFT 8u
#define BLW_MAP_STATUS_REASON_INDEX_MASK  (0xFFu << 8)
#define BLW_MAP_STATUS_COMPUTE_BANK       (1u << 16)
#define BLW_MAP_STATUS_PLAYOUT_BANK       (1u << 17)
#define BLW_MAP_STATUS_SWAP_PENDING       (1u << 18)
#define BLW_MAP_STATUS_MAP_VALID          (1u << 19)

/* Map checker reasons (LAST_REASON) */
#define BLW_REJ_NONE                0u
#define BLW_REJ_CRC                 1u
#define BLW_REJ_CHAN_COUNT          2u
#define BLW_REJ_ELECTRODE           3u
#define BLW_REJ_N_RANGE             4u
#define BLW_REJ_ORDER               5u
#define BLW_REJ_T_ABOVE_C           6u
#define BLW_REJ_SLOPE               7u
#define BLW_REJ_FRAME_LEN           8u
#define BLW_REJ_PULSE_WIDTH         9u
#define BLW_REJ_ELEC_RATE           10u
#define BLW_REJ_INTERVAL            11u
#define BLW_REJ_AGG_RATE            12u
#define BLW_REJ_WINDOW              13u
#define BLW_REJ_NR_SLOPE            14u
#define BLW_REJ_LOUD_TABLE          15u
#define BLW_REJ_DIV_PHASE           16u
#define BLW_REJ_BUSY                17u
#define BLW_REJ_CHARGE_FLOOR        18u
#define BLW_REJ_CMD_TIMEOUT         19u
#define BLW_REJ_COMMIT_SLOT         20u
#define BLW_REJ_AC_MPO              21u
#define BLW_REJ_AC_GAIN             22u
#define BLW_REJ_AC_DELAY            23u
#define BLW_REJ_AC_XOVER            24u

/* ELEC_DISABLE, ELEC_AUTO_DISABLE */
#define BLW_ELEC_MASK               0x00FFFFFFu

/* WDOG_LOAD */
#define BLW_WDOG_LOAD_MASK          0x0000FFFFu

/* COEF_ADDR and COEF_DATA: taps 0 to 63 of each channel, word channel * 64 + tap;
   tap 127 - j is the conjugate of tap j and is not loaded */
#define BLW_COEF_ADDR_ADDRESS_MASK  0x00000FFFu
#define BLW_COEF_TAPS_STORED        64u
#define BLW_COEF_WORDS              1536u
#define BLW_COEF_WORD(c, j)         ((unsigned)(c) * BLW_COEF_TAPS_STORED + (unsigned)(j))
#define BLW_COEF_ADDR_AUTO_INCREMENT (1u << 31)
#define BLW_COEF_DATA_RE_SHIFT      0u
#define BLW_COEF_DATA_RE_MASK       0x0000FFFFu
#define BLW_COEF_DATA_IM_SHIFT      16u
#define BLW_COEF_DATA_IM_MASK       0xFFFF0000u

/* Fitted feedback paths: word 1,536 + mic * 64 + tap, COEF_DATA[23:0] signed Q1.23.
   These words may be accessed while CTRL.RUN is 1. */
#define BLW_FIT_PATH_BASE           1536u
#define BLW_FIT_PATH_TAPS           64u
#define BLW_FIT_PATH_WORDS          128u
#define BLW_COEF_WORDS_ALL          1664u
#define BLW_FIT_PATH_WORD(m, k)     (BLW_FIT_PATH_BASE + (unsigned)(m) * BLW_FIT_PATH_TAPS + \
                                     (unsigned)(k))
#define BLW_FIT_PATH_TAP_MASK       0x00FFFFFFu
#define BLW_MIC_FRONT               0u
#define BLW_MIC_REAR                1u

/* STREAM_SEL0 (channels 0..15) and STREAM_SEL1 (channels 16..23) */
#define BLW_STREAM_SEL_SHIFT(c)     (2u * ((unsigned)(c) % 16u))
#define BLW_STREAM_SEL_MASK(c)      (3u << BLW_STREAM_SEL_SHIFT(c))
#define BLW_STREAM_24K              0u
#define BLW_STREAM_12K              1u
#define BLW_STREAM_6K               2u

/* EVENT_COUNT and EVENT_DATA */
#define BLW_EVENT_COUNT_LEVEL_MASK    0x0000003Fu
#define BLW_EVENT_COUNT_DROPPED_SHIFT 16u
#define BLW_EVENT_COUNT_DROPPED_MASK  0xFFFF0000u
#define BLW_EVENT_DATA_CODE_SHIFT     24u
#define BLW_EVENT_DATA_CODE_MASK      0xFF000000u
#define BLW_EVENT_DATA_ARG_MASK       0x00FFFFFFu

/* Event codes */
#define BLW_EV_MAP_ACCEPTED         0x01u
#define BLW_EV_MAP_REJECTED         0x02u
#define BLW_EV_SWAP_COMPUTE         0x03u
#define BLW_EV_SWAP_PLAYOUT         0x04u
#define BLW_EV_MIC_FLAGS            0x10u
#define BLW_EV_MICS_BOTH_OUT        0x11u
#define BLW_EV_I2S_SLIP             0x12u
#define BLW_EV_BF_RESET             0x13u
#define BLW_EV_PULSE_DROPPED        0x20u
#define BLW_EV_LIST_OVERRUN         0x21u
#define BLW_EV_LIST_POISONED        0x22u
#define BLW_EV_LINK_LOST            0x30u
#define BLW_EV_LINK_LOCKED          0x31u
#define BLW_EV_CMD_DONE             0x32u
#define BLW_EV_CMD_FAILED           0x33u
#define BLW_EV_BT_CRC_ERROR         0x34u
#define BLW_EV_IMP_DISABLE          0x35u
#define BLW_EV_RAM_CORRECTED        0x40u
#define BLW_EV_SCRUB_CORRECTED      0x41u
#define BLW_EV_WATCHDOG_FIRST       0x50u
#define BLW_EV_BIN_STATE            0x60u
#define BLW_EV_BIN_MISMATCH         0x61u
#define BLW_EV_BIN_COUNT_JUMP       0x62u
#define BLW_EV_BIN_STEP             0x63u
#define BLW_EV_BIN_MAIL_LOST        0x64u
#define BLW_EV_TIMED_LATE           0x65u
#define BLW_EV_TIMED_CANCEL         0x66u
#define BLW_EV_AC_OVERLOAD          0x70u
#define BLW_EV_AC_PATH_ERROR        0x71u
#define BLW_EV_AC_GUARD_RESET       0x72u
#define BLW_EV_AC_RESTART           0x73u
#define BLW_EV_FAULT_RAM_DED        0x80u
#define BLW_EV_FAULT_MAP_CRC        0x81u
#define BLW_EV_FAULT_LOUDNESS       0x82u
#define BLW_EV_FAULT_FRAMER         0x83u
#define BLW_EV_FAULT_WATCHDOG       0x84u
#define BLW_EV_FAULT_AC_MPO         0x85u
#define BLW_EV_FAULT_AC_OVERLOAD    0x86u
#define BLW_EV_FAULT_AC_RAM         0x87u
#define BLW_EV_FAULT_AC_PATH        0x88u

/* LINK_STATUS */
#define BLW_LINK_STATUS_STATE_MASK          0x00000003u
#define BLW_LINK_STATUS_LAST_SEQ_SHIFT      4u
#define BLW_LINK_STATUS_LAST_SEQ_MASK       0x000000F0u
#define BLW_LINK_STATUS_VALID_FRAMES_SHIFT  8u
#define BLW_LINK_STATUS_VALID_FRAMES_MASK   0x0000FF00u
#define BLW_LINK_LOST               0u
#define BLW_LINK_RELOCKING          1u
#define BLW_LINK_LOCKED             2u

/* CMD_PUSH */
#define BLW_CMD_PUSH_OPCODE_SHIFT   24u
#define BLW_CMD_PUSH_OPCODE_MASK    0x0F000000u
#define BLW_CMD_PUSH_ARG_MASK       0x00FFFFFFu
#define BLW_CMD_NOP                 0u
#define BLW_CMD_RELOCK              1u
#define BLW_CMD_STATUS_POLL         2u
#define BLW_CMD_MEAS_SETUP          3u

/* CMD_STATUS */
#define BLW_CMD_STATUS_LEVEL_MASK           0x00000007u
#define BLW_CMD_STATUS_WAITING              (1u << 4)
#define BLW_CMD_STATUS_LAST_DONE            (1u << 5)
#define BLW_CMD_STATUS_LAST_FAILED          (1u << 6)
#define BLW_CMD_STATUS_LAST_SEQ_SHIFT       8u
#define BLW_CMD_STATUS_LAST_SEQ_MASK        0x00000F00u

/* SCRUB_CTRL and SCRUB_STATUS */
#define BLW_SCRUB_CTRL_ENABLE               (1u << 0)
#define BLW_SCRUB_CTRL_INTERVAL_SHIFT       16u
#define BLW_SCRUB_CTRL_INTERVAL_MASK        0xFFFF0000u
#define BLW_SCRUB_STATUS_CORRECTED_MASK     0x0000FFFFu
#define BLW_SCRUB_STATUS_SWEEPS_SHIFT       16u
#define BLW_SCRUB_STATUS_SWEEPS_MASK        0xFFFF0000u

/* IMPEDANCE */
#define BLW_IMPEDANCE_VALUE_MASK    0x000003FFu
#define BLW_IMPEDANCE_COMPLIANCE_OK (1u << 10)
#define BLW_IMPEDANCE_VALID         (1u << 11)

/* Map word 2: AGC linking on */
#define BLW_MAP_AGC_LINK            (1u << 26)

/* BIN_CTRL: DOWN_SLOTS n gives link down after n + 1 slots without a good frame */
#define BLW_BIN_CTRL_ENABLE                 (1u << 0)
#define BLW_BIN_CTRL_FOLLOWER               (1u << 1)
#define BLW_BIN_CTRL_DOWN_SLOTS_SHIFT       8u
#define BLW_BIN_CTRL_DOWN_SLOTS_MASK        0x00000F00u

/* BIN_TIMING: modem delay 0 to 2,560 cycles, offset -1,280 to 1,280 cycles */
#define BLW_BIN_TIMING_MODEM_DELAY_MASK     0x00000FFFu
#define BLW_BIN_TIMING_OFFSET_SHIFT         16u
#define BLW_BIN_TIMING_OFFSET_MASK          0x0FFF0000u
#define BLW_BIN_MODEM_DELAY_MAX             2560u
#define BLW_BIN_OFFSET_MAX                  1280

/* BIN_STATUS */
#define BLW_BIN_STATUS_STATE_MASK           0x00000003u
#define BLW_BIN_STATUS_FAR_FOLLOWER         (1u << 2)
#define BLW_BIN_STATUS_ROLE_MISMATCH        (1u << 3)
#define BLW_BIN_STATUS_COUNT_VALID          (1u << 4)
#define BLW_BIN_STATUS_AGC_LINKED           (1u << 5)
#define BLW_BIN_STATUS_PHASE_ERROR_SHIFT    16u
#define BLW_BIN_STATUS_PHASE_ERROR_MASK     0x0FFF0000u
#define BLW_BIN_DOWN                        0u
#define BLW_BIN_UP                          1u
#define BLW_BIN_LOCKED                      2u
#define BLW_BIN_LOCK_WINDOW                 32

/* BIN_MAIL_STATUS: TX_NUM is the last message started, 0 before any */
#define BLW_BIN_MAIL_TX_BUSY                (1u << 0)
#define BLW_BIN_MAIL_RX_VALID               (1u << 1)
#define BLW_BIN_MAIL_TX_NUM_SHIFT           4u
#define BLW_BIN_MAIL_TX_NUM_MASK            0x000000F0u
#define BLW_BIN_MAIL_RX_NUM_SHIFT           8u
#define BLW_BIN_MAIL_RX_NUM_MASK            0x00000F00u
#define BLW_BIN_MAIL_LOST_SHIFT             16u
#define BLW_BIN_MAIL_LOST_MASK              0xFFFF0000u

/* BIN_COMMIT_CTRL */
#define BLW_BIN_COMMIT_ARM                  (1u << 0)
#define BLW_BIN_COMMIT_CANCEL               (1u << 1)
#define BLW_BIN_COMMIT_PENDING              (1u << 8)
#define BLW_BIN_COMMIT_LATE                 (1u << 9)
#define BLW_BIN_COMMIT_CANCELLED            (1u << 10)
#define BLW_BIN_COMMIT_WINDOW               65536u

/* Event arguments: BinState old state in 3:2, new in 1:0, TimedLate reason */
#define BLW_EV_BIN_STATE_OLD_SHIFT          2u
#define BLW_EV_BIN_STATE_NEW_MASK           0x3u
#define BLW_TIMED_LATE_AT_CHECK             0u
#define BLW_TIMED_LATE_JUMP                 1u
#define BLW_TIMED_LATE_INVALID              2u

/* RAM identifiers in RamCorrected, ScrubCorrected and FaultRamDed, arg 23:22 */
#define BLW_EV_RAM_SHIFT                    22u
#define BLW_RAM_COEF                        0u
#define BLW_RAM_HIST                        1u
#define BLW_RAM_ALIGN                       2u

/* Acoustic event arguments */
#define BLW_EV_AC_OVERLOAD_COUNT_MASK       0x0000FFFFu
#define BLW_EV_AC_PATH_INDEX_MASK           0x0000007Fu
#define BLW_EV_AC_GUARD_MIC                 (1u << 0)
#define BLW_EV_AC_GUARD_POWER               (1u << 1)
#define BLW_EV_AC_MIC                       (1u << 0)
#define BLW_EV_AC_MAGNITUDE_MASK            0x00FFFFFFu
#define BLW_EV_AC_RAM_ADDR_MASK             0x000000FFu

/* AC_CTRL */
#define BLW_AC_CTRL_RCV_MUTE                (1u << 0)
#define BLW_AC_CTRL_AFC_FREEZE              (1u << 1)
#define BLW_AC_CTRL_AFC_RESTART             (1u << 2)

/* AC_VOLUME: Q1.15, values above unity act as unity */
#define BLW_AC_VOLUME_MASK                  0x0000FFFFu
#define BLW_AC_VOLUME_UNITY                 32768u
#define BLW_AC_VOLUME_STEP                  128u

/* AC_STATUS: PATH_VALID and ADAPTING have one bit per microphone */
#define BLW_AC_STATUS_RCV_ENABLED           (1u << 0)
#define BLW_AC_STATUS_RCV_MUTED             (1u << 1)
#define BLW_AC_STATUS_RAMPING               (1u << 2)
#define BLW_AC_STATUS_LIMITING              (1u << 3)
#define BLW_AC_STATUS_PATH_VALID(m)         (1u << (4u + (unsigned)(m)))
#define BLW_AC_STATUS_ADAPTING(m)           (1u << (6u + (unsigned)(m)))
#define BLW_AC_STATUS_ALIGN_INIT            (1u << 8)

/* AC_FAULT, write 1 to clear */
#define BLW_AC_FAULT_MPO                    (1u << 0)
#define BLW_AC_FAULT_OVERLOAD               (1u << 1)
#define BLW_AC_FAULT_ALIGN_RAM              (1u << 2)
#define BLW_AC_FAULT_PATH                   (1u << 3)
#define BLW_AC_FAULT_ALL                    0x0000000Fu

/* AFC_TAP_ADDR: index mic * 64 + tap; AFC_TAP_DATA is signed Q1.23, sign-extended */
#define BLW_AFC_TAP_ADDR_INDEX_MASK         0x0000007Fu
#define BLW_AFC_TAP_ADDR_AUTO_INCREMENT     (1u << 31)
#define BLW_AFC_TAP_INDEX(m, k)             ((unsigned)(m) * 64u + (unsigned)(k))

/* AC_COUNTS, both saturating */
#define BLW_AC_COUNTS_OVERLOADS_MASK        0x0000FFFFu
#define BLW_AC_COUNTS_GUARD_RESETS_SHIFT    16u
#define BLW_AC_COUNTS_GUARD_RESETS_MASK     0xFFFF0000u

/* Acoustic map words; band b is 0 to 3 */
#define BLW_MAP_W_AC_CFG                    21u
#define BLW_MAP_W_AC_OUT                    22u
#define BLW_MAP_W_AC_GUARD0                 23u
#define BLW_MAP_W_AC_GUARD1                 24u
#define BLW_MAP_W_AC_BAND_A(b)              (25u + (unsigned)(b))
#define BLW_MAP_W_AC_BAND_B(b)              (121u + (unsigned)(b))
#define BLW_AC_BANDS                        4u

/* Word 21 */
#define BLW_MAP_AC_ENABLE                   (1u << 0)
#define BLW_MAP_AC_AFC_ADAPT                (1u << 1)
#define BLW_MAP_AC_SHIFT_HZ_SHIFT           2u
#define BLW_MAP_AC_SHIFT_HZ_MASK            0x0000007Cu
#define BLW_MAP_AC_XOVER_SHIFT(i)           (8u + 4u * (unsigned)(i))
#define BLW_MAP_AC_XOVER_MASK(i)            (0xFu << BLW_MAP_AC_XOVER_SHIFT(i))
#define BLW_MAP_AC_AFC_BULK_SHIFT           20u
#define BLW_MAP_AC_AFC_BULK_MASK            0x03F00000u
#define BLW_MAP_AC_LIM_RELEASE_SHIFT        26u
#define BLW_MAP_AC_LIM_RELEASE_MASK         0x7C000000u

/* Word 22 */
#define BLW_MAP_AC_ALIGN_DELAY_MASK         0x000000FFu
#define BLW_MAP_AC_AFC_MU_SHIFT             8u
#define BLW_MAP_AC_AFC_MU_MASK              0x0000FF00u
#define BLW_MAP_AC_MPO_SHIFT                16u
#define BLW_MAP_AC_MPO_MASK                 0xFFFF0000u

/* Words 23 and 24 */
#define BLW_MAP_AC_AFC_TAP_BOUND_MASK       0x0000FFFFu
#define BLW_MAP_AC_AFC_GUARD_MARGIN_SHIFT   16u
#define BLW_MAP_AC_AFC_GUARD_MARGIN_MASK    0xFFFF0000u
#define BLW_MAP_AC_AFC_GUARD_HOLD_MASK      0x0000FFFFu
#define BLW_MAP_AC_OVL_WINDOW_SHIFT         16u
#define BLW_MAP_AC_OVL_WINDOW_MASK          0xFFFF0000u

/* Words 25 + b and 121 + b */
#define BLW_MAP_AC_BAND_GAIN_MASK           0x0000FFFFu
#define BLW_MAP_AC_BAND_THRESHOLD_SHIFT     16u
#define BLW_MAP_AC_BAND_THRESHOLD_MASK      0xFFFF0000u
#define BLW_MAP_AC_BAND_SLOPE_MASK          0x000000FFu
#define BLW_MAP_AC_BAND_ATTACK_SHIFT        8u
#define BLW_MAP_AC_BAND_ATTACK_MASK         0x00001F00u
#define BLW_MAP_AC_BAND_RELEASE_SHIFT       16u
#define BLW_MAP_AC_BAND_RELEASE_MASK        0x001F0000u

/* Acoustic limits checked by the map checker (rules 20 to 23) */
#define BLW_AC_MPO_CEILING                  46341u
#define BLW_AC_GAIN_MAX                     27213
#define BLW_AC_ALIGN_MAX                    240u
#define BLW_AC_XOVER_CODES                  16u

#endif
