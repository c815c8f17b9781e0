/* =============================================================================
 * sn_regs.h : register offsets and fields of the host pages
 * ============================================================================= */
#ifndef SN_REGS_H
#define SN_REGS_H

/* -----------------------------------------------------------------------------
 * Identity values
 * ----------------------------------------------------------------------------- */
#define SN_ID_VALUE                 0x534E4753u
#define SN_VERSION_VALUE            0x00010000u

/* -----------------------------------------------------------------------------
 * Partition page: identity and control
 * ----------------------------------------------------------------------------- */
#define SN_REG_ID                   0x00000u
#define SN_REG_VERSION              0x00004u
#define SN_REG_BUILD                0x00008u
#define SN_REG_PARTITION            0x0000Cu
#define SN_REG_TICK_LO              0x00010u
#define SN_REG_TICK_HI              0x00014u
#define SN_REG_OWNERSHIP            0x00020u

#define SN_REG_IRQ_STATUS           0x00100u
#define SN_REG_IRQ_ENABLE           0x00104u
#define SN_REG_IRQ_PENDING          0x00108u
#define SN_REG_SOFT_RESET           0x00110u
#define SN_REG_ACCESS_ERRORS        0x00114u

/* -----------------------------------------------------------------------------
 * Partition page: time
 * ----------------------------------------------------------------------------- */
#define SN_REG_MEAS_CTRL            0x00200u
#define SN_REG_MEAS_INTERVAL        0x00204u
#define SN_REG_MEAS_TICK_LO         0x00208u
#define SN_REG_MEAS_TICK_HI         0x0020Cu
#define SN_REG_PPS_CTRL             0x00210u
#define SN_REG_PPS_PERIOD           0x00214u
#define SN_REG_PPS_WIDTH            0x00218u
#define SN_REG_PPS_TICK_LO          0x0021Cu
#define SN_REG_PPS_TICK_HI          0x00220u
#define SN_REG_TM_LOST              0x00230u
#define SN_REG_TM_CTRL              0x00240u
#define SN_REG_TM_STATUS            0x00244u
#define SN_REG_TM_TICK_LO           0x00248u
#define SN_REG_TM_TICK_HI           0x0024Cu
#define SN_REG_TM_SAMPLE_LO(b)      (0x00250u + 8u * (unsigned)(b))
#define SN_REG_TM_SAMPLE_HI(b)      (0x00254u + 8u * (unsigned)(b))

/* -----------------------------------------------------------------------------
 * Partition page: dump ring and ring peek
 * ----------------------------------------------------------------------------- */
#define SN_REG_DUMP_BASE_LO         0x00300u
#define SN_REG_DUMP_BASE_HI         0x00304u
#define SN_REG_DUMP_SIZE            0x00308u
#define SN_REG_DUMP_CTRL            0x0030Cu
#define SN_REG_DUMP_WIDX            0x00310u
#define SN_REG_DUMP_RIDX            0x00314u
#define SN_REG_DUMP_DROPS           0x00318u
#define SN_REG_DUMP_STATUS          0x0031Cu

#define SN_REG_PEEK_WORD_LO         0x00400u
#define SN_REG_PEEK_WORD_HI         0x00404u
#define SN_REG_PEEK_CTRL            0x00408u
#define SN_REG_PEEK_STATUS          0x0040Cu
#define SN_REG_PEEK_BLANK           0x00410u
#define SN_REG_PEEK_DATA(k)         (0x00440u + 4u * (unsigned)(k))

/* -----------------------------------------------------------------------------
 * Partition page: peak and snapshot rings, snapshot capture
 * ----------------------------------------------------------------------------- */
#define SN_REG_PEAK_BASE_LO         0x00600u
#define SN_REG_PEAK_BASE_HI         0x00604u
#define SN_REG_PEAK_SIZE            0x00608u
#define SN_REG_PEAK_CTRL            0x0060Cu
#define SN_REG_PEAK_WIDX            0x00610u
#define SN_REG_PEAK_RIDX            0x00614u
#define SN_REG_PEAK_DROPS           0x00618u
#define SN_REG_PEAK_STATUS          0x0061Cu

#define SN_REG_SNAP_BASE_LO         0x00620u
#define SN_REG_SNAP_BASE_HI         0x00624u
#define SN_REG_SNAP_SIZE            0x00628u
#define SN_REG_SNAP_CTRL            0x0062Cu
#define SN_REG_SNAP_WIDX            0x00630u
#define SN_REG_SNAP_RIDX            0x00634u
#define SN_REG_SNAP_DROPS           0x00638u
#define SN_REG_SNAP_STATUS          0x0063Cu

#define SN_REG_CAPTURE_CTRL         0x00640u
#define SN_REG_CAPTURE_START_LO     0x00644u
#define SN_REG_CAPTURE_START_HI     0x00648u
#define SN_REG_CAPTURE_LENGTH       0x0064Cu
#define SN_REG_CAPTURE_STATUS       0x00650u
#define SN_REG_CAPTURE_COUNT        0x00654u
#define SN_REG_CAPTURE_BUFFER_LO    0x00658u
#define SN_REG_CAPTURE_BUFFER_HI    0x0065Cu
#define SN_REG_DMA_STALE            0x00660u

/* -----------------------------------------------------------------------------
 * Partition page: acquisition jobs
 * ----------------------------------------------------------------------------- */
#define SN_REG_ACQ_TAG              0x00700u
#define SN_REG_ACQ_SNAPSHOT_LO      0x00704u
#define SN_REG_ACQ_SNAPSHOT_HI      0x00708u
#define SN_REG_ACQ_SNAPSHOT_BEATS   0x0070Cu
#define SN_REG_ACQ_CODE             0x00710u
#define SN_REG_ACQ_CODE_LENGTH      0x00714u
#define SN_REG_ACQ_MODE             0x00718u
#define SN_REG_ACQ_CARRIER_RATE     0x0071Cu
#define SN_REG_ACQ_RESAMPLE_RATE    0x00720u
#define SN_REG_ACQ_CODE_RATE        0x00724u
#define SN_REG_ACQ_DOPPLER          0x00728u
#define SN_REG_ACQ_BINS             0x0072Cu
#define SN_REG_ACQ_THRESHOLD        0x00730u
#define SN_REG_ACQ_SUBMIT           0x00740u
#define SN_REG_ACQ_STATUS           0x00744u
#define SN_REG_ACQ_ACCEPTED         0x00748u
#define SN_REG_ACQ_REFUSED          0x0074Cu
#define SN_REG_ACQ_BINS_SERVED      0x00750u
#define SN_REG_ACQ_JOBS_DONE        0x00754u

/* -----------------------------------------------------------------------------
 * Partition page: code memory window
 * ----------------------------------------------------------------------------- */
#define SN_REG_CODE_ADDR            0x00500u
#define SN_REG_CODE_DATA_LO         0x00504u
#define SN_REG_CODE_DATA_HI         0x00508u

/* -----------------------------------------------------------------------------
 * Partition page: band and channel blocks
 * ----------------------------------------------------------------------------- */
#define SN_REG_BAND(b)              (0x01000u + 0x100u * (unsigned)(b))
#define SN_BAND_FE_CTRL             0x00u
#define SN_BAND_FE_AGC_TARGET       0x04u
#define SN_BAND_FE_CMD              0x08u
#define SN_BAND_IM_CTRL             0x0Cu
#define SN_BAND_IM_TARGET           0x10u
#define SN_BAND_IM_BLANK            0x14u
#define SN_BAND_IM_NOTCH(n)         (0x18u + 4u * (unsigned)(n))
#define SN_BAND_FE_STATUS           0x20u
#define SN_BAND_SAMPLE_INDEX_LO     0x24u
#define SN_BAND_SAMPLE_INDEX_HI     0x28u
#define SN_BAND_RING_WIDX_LO        0x2Cu
#define SN_BAND_RING_WIDX_HI        0x30u
#define SN_BAND_IM_BLANK_COUNT      0x34u
#define SN_BAND_IM_NOTCH_STATUS(n)  (0x38u + 4u * (unsigned)(n))
#define SN_BAND_HIST_I(k)           (0x40u + 4u * (unsigned)(k))
#define SN_BAND_HIST_Q(k)           (0x80u + 4u * (unsigned)(k))

#define SN_CHAN_BASE(c)             (0x20000u + 0x400u * (unsigned)(c))
#define SN_REG_CHAN(c, w)           (SN_CHAN_BASE(c) + 4u * (unsigned)(w))

/* -----------------------------------------------------------------------------
 * Channel block: byte offsets from SN_CHAN_BASE(c)
 * ----------------------------------------------------------------------------- */
#define SN_CHAN_CFG(w)              (0x000u + 4u * (unsigned)(w))
#define SN_CHAN_CMD_FLAGS           0x100u
#define SN_CHAN_CMD_CARR_RATE       0x104u
#define SN_CHAN_CMD_CODE_RATE       0x108u
#define SN_CHAN_CMD_CARR_PHASE      0x10Cu
#define SN_CHAN_CMD_SLEW            0x110u
#define SN_CHAN_CMD_COMMIT          0x1FCu
#define SN_CHAN_ALLOC               0x200u
#define SN_CHAN_START_LO            0x204u
#define SN_CHAN_START               0x208u
#define SN_CHAN_STOP                0x20Cu
#define SN_CHAN_FREE                0x210u
#define SN_CHAN_STATUS              0x220u
#define SN_CHAN_RESULT              0x224u
#define SN_CHAN_GEN                 0x228u
#define SN_CHAN_EPOCH               0x22Cu
#define SN_CHAN_CMD_EPOCH           0x230u
#define SN_CHAN_FLAGS               0x234u
#define SN_CHAN_LANE_LOAD(l)        (0x240u + 4u * (unsigned)(l))
#define SN_CHAN_STALE_COUNT         0x260u
#define SN_CHAN_LATE_COUNT          0x264u
#define SN_CHAN_MISS_COUNT          0x268u

/* -----------------------------------------------------------------------------
 * Lock page
 * ----------------------------------------------------------------------------- */
#define SN_LOCK_CTRL                0x00000u
#define SN_LOCK_ERRORS              0x00004u
#define SN_LOCK_BAND_OWNER          0x00010u
#define SN_LOCK_PPS_OWNER           0x00014u
#define SN_LOCK_MEAS_OWNER          0x00018u
#define SN_LOCK_CODE_SPLIT_DATA     0x00020u
#define SN_LOCK_CODE_SPLIT_PILOT    0x00024u
#define SN_LOCK_ACQ_WEIGHT          0x00028u
#define SN_LOCK_WINDOW_BASE_LO(p)   (0x00030u + 0x10u * (unsigned)(p))
#define SN_LOCK_WINDOW_BASE_HI(p)   (0x00034u + 0x10u * (unsigned)(p))
#define SN_LOCK_WINDOW_SIZE_LO(p)   (0x00038u + 0x10u * (unsigned)(p))
#define SN_LOCK_WINDOW_SIZE_HI(p)   (0x0003Cu + 0x10u * (unsigned)(p))
#define SN_LOCK_REGULATOR(c)        (0x00050u + 4u * (unsigned)(c))
#define SN_LOCK_REGULATOR_B(c)      (0x00060u + 4u * (unsigned)(c))
#define SN_LOCK_LANE_OWNER(l)       (0x00100u + 4u * (unsigned)(l))
#define SN_LOCK_LANE_SHARE(l)       (0x00140u + 4u * (unsigned)(l))
#define SN_LOCK_CHAN_ASSIGN(c)      (0x00400u + 4u * (unsigned)(c))

/* -----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------- */
#define SN_IRQ_ACCESS_ERROR         (1u << 11)
#define SN_IRQ_CADENCE_ERROR        (1u << 10)
#define SN_IRQ_TIME_MARK            (1u << 9)
#define SN_IRQ_RING_OVERRUN         (1u << 8)
#define SN_IRQ_DEADLINE_MISS        (1u << 7)
#define SN_IRQ_COMMAND_LATE         (1u << 6)
#define SN_IRQ_STALE_DROP           (1u << 5)
#define SN_IRQ_DMA_RING_FULL        (1u << 4)
#define SN_IRQ_DMA_ERROR            (1u << 3)
#define SN_IRQ_SOFT_RESET_DONE      (1u << 2)
#define SN_IRQ_ACQ_DONE             (1u << 1)
#define SN_IRQ_SNAPSHOT_DONE        (1u << 0)

#define SN_SOFT_RESET_START         (1u << 0)
#define SN_SOFT_RESET_DONE          (1u << 1)

#define SN_DUMP_STATUS_ACTIVE       (1u << 0)
#define SN_DUMP_STATUS_HALTED       (1u << 1)
#define SN_DUMP_STATUS_WINDOW_ERROR (1u << 2)
#define SN_DUMP_STATUS_BUSY         (1u << 3)

#define SN_CAPTURE_START            (1u << 0)
#define SN_CAPTURE_NEXT             (1u << 1)
#define SN_CAPTURE_BAND(b)          ((unsigned)(b) << 4)

#define SN_CAPTURE_STATUS_BUSY      (1u << 0)
#define SN_CAPTURE_STATUS_DONE      (1u << 1)
#define SN_CAPTURE_STATUS_TRUNCATED (1u << 2)
#define SN_CAPTURE_STATUS_REFUSED   (1u << 3)

#define SN_ACQ_CODE_PILOT           (1u << 31)
#define SN_ACQ_MODE(signal, log2_points, coherent, noncoherent) \
  ((unsigned)(signal) | ((unsigned)(log2_points) << 4) | ((unsigned)(coherent) << 8) | \
   ((unsigned)(noncoherent) << 16))
#define SN_ACQ_DOPPLER(first, step) \
  (((unsigned)(first) & 0x3FFFu) | ((unsigned)(step) << 16))
#define SN_ACQ_SUBMIT               (1u << 0)

#define SN_ACQ_STATUS_QUEUED(s)     ((unsigned)(s) & 0x7u)
#define SN_ACQ_STATUS_ACTIVE        (1u << 4)
#define SN_ACQ_STATUS_PENDING       (1u << 8)
#define SN_ACQ_STATUS_ACCEPTED      (1u << 9)
#define SN_ACQ_STATUS_REFUSED       (1u << 10)
#define SN_ACQ_STATUS_CODE(s)       (((unsigned)(s) >> 12) & 0x7u)

#define SN_PEEK_STATUS_BUSY         (1u << 0)
#define SN_PEEK_STATUS_VALID        (1u << 1)
#define SN_PEEK_STATUS_OVERRUN      (1u << 2)
#define SN_PEEK_STATUS_ERROR        (1u << 3)

#define SN_CODE_ADDR_PILOT          (1u << 31)
#define SN_CODE_ADDR_WORD           0x00001FFFu

#define SN_CHAN_RESULT_CODE(r)      ((unsigned)(r) & 0xFu)
#define SN_CHAN_RESULT_WORD(r)      (((unsigned)(r) >> 8) & 0xFFu)
#define SN_CHAN_RESULT_CHECK(r)     (((unsigned)(r) >> 16) & 0x7u)

#define SN_RESULT_OK                0u
#define SN_RESULT_STATE             1u
#define SN_RESULT_BUSY              2u
#define SN_RESULT_LANE              3u
#define SN_RESULT_BAND              4u
#define SN_RESULT_LOAD              5u
#define SN_RESULT_SHARE             6u
#define SN_RESULT_SLOTS             7u
#define SN_RESULT_PAST              8u
#define SN_RESULT_INTERVAL          9u
#define SN_RESULT_CODE              10u
#define SN_RESULT_RATE              11u
#define SN_RESULT_LATE              12u
#define SN_RESULT_PENDING           13u
#define SN_RESULT_ADDRESS           14u
#define SN_RESULT_OWNER             15u

#define SN_CODE_CHECK_OK            0u
#define SN_CODE_CHECK_MODE          1u
#define SN_CODE_CHECK_LENGTH        2u
#define SN_CODE_CHECK_RESTART       3u
#define SN_CODE_CHECK_SECONDARY     4u
#define SN_CODE_CHECK_REGION        5u
#define SN_CODE_CHECK_RATE          6u
#define SN_CODE_CHECK_SWITCH        7u

#define SN_CHAN_ASSIGNED            (1u << 0)
#define SN_CHAN_OWNER_B             (1u << 1)

#define SN_LANE_OWNER_A             0u
#define SN_LANE_OWNER_B             1u
#define SN_LANE_OWNER_SHARED        2u
#define SN_LANE_OWNER_NONE          3u

#define SN_RECORD_BYTES             128u

#endif
