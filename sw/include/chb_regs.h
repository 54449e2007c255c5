#ifndef CHB_REGS_H
#define CHB_REGS_H

#include <stdint.h>

#define CHB_FIELD_GET(val, shift, mask) (((uint32_t)(val) >> (shift)) & (mask))
#define CHB_FIELD_PUT(val, shift, mask) (((uint32_t)(val) & (mask)) << (shift))

#define CHB_NUM_CHAN 64u
#define CHB_STREAM_WIDE 2u

/* GLOBAL */
#define CHB_ID                      0x0000u
#define CHB_ID_VALUE                0x43484247u
#define CHB_VERSION                 0x0004u
#define CHB_VERSION_VALUE           0x00010000u
#define CHB_BUILD                   0x0008u
#define CHB_BUILD_NUM_STREAMS_SHIFT 0
#define CHB_BUILD_NUM_STREAMS_MASK  0x3u
#define CHB_BUILD_HAS_ITF           (1u << 2)
#define CHB_BUILD_HAS_LOOP          (1u << 3)
#define CHB_BUILD_HAS_ACQ           (1u << 4)
#define CHB_BUILD_HAS_WIDE          (1u << 5)
#define CHB_BUILD_HAS_VEC           (1u << 6)
#define CHB_BUILD_NUM_CHAN_SHIFT    8
#define CHB_BUILD_NUM_CHAN_MASK     0xFFu
#define CHB_CTRL                    0x000Cu
#define CHB_CTRL_QUIESCE            (1u << 0)
#define CHB_STATUS                  0x0010u
#define CHB_STATUS_IDLE             (1u << 0)
#define CHB_STATUS_TIME_VALID       (1u << 1)
#define CHB_STATUS_FE_RUNNING       (1u << 2)
#define CHB_STATUS_FE_READY         (1u << 3)
#define CHB_IRQ_STATUS              0x0020u
#define CHB_IRQ_ENABLE              0x0024u
#define CHB_REFUSED_LO              0x0030u
#define CHB_REFUSED_HI              0x0034u

/* INTERRUPT BITS */
#define CHB_IRQ_CMD_REFUSED         (1u << 0)
#define CHB_IRQ_CHAN_OVERRUN        (1u << 1)
#define CHB_IRQ_TRK_WM              (1u << 2)
#define CHB_IRQ_MEAS_WM             (1u << 3)
#define CHB_IRQ_RING_DROP           (1u << 4)
#define CHB_IRQ_AXI_ERROR           (1u << 5)
#define CHB_IRQ_RING_FATAL          (1u << 6)
#define CHB_IRQ_EPOCH_LOST          (1u << 7)
#define CHB_IRQ_STREAM_BREAK        (1u << 8)
#define CHB_IRQ_FE_APPLIED          (1u << 9)
#define CHB_IRQ_HIST                (1u << 10)
#define CHB_IRQ_TIME_MARK           (1u << 11)
#define CHB_IRQ_PPS                 (1u << 12)
#define CHB_IRQ_ACQ_DONE            (1u << 13)
#define CHB_IRQ_ACQ_ERROR           (1u << 14)
#define CHB_IRQ_LOCK_LOST           (1u << 15)
#define CHB_IRQ_TMARK_LOST          (1u << 16)
#define CHB_IRQ_LOOP_REFUSED        (1u << 17)
#define CHB_IRQ_VEC_REFUSED         (1u << 18)
#define CHB_IRQ_VEC_STALE           (1u << 19)
#define CHB_IRQ_ALL                 0xFFFFFu

/* FRONT END */
#define CHB_FE_CTRL                 0x0100u
#define CHB_FE_CTRL_ENABLE          (1u << 0)
#define CHB_FE_CTRL_MODE_REAL_IF    (1u << 1)
#define CHB_FE_STATUS               0x0104u
#define CHB_FE_STATUS_RUNNING       (1u << 0)
#define CHB_FE_STATUS_READY         (1u << 1)
#define CHB_FE_STATUS_APPLY_PENDING (1u << 2)
#define CHB_FE_IF_STEP              0x0108u
#define CHB_FE_APPLY                0x010Cu
#define CHB_FE_APPLY_GO             (1u << 0)
#define CHB_FE_GAIN0                0x0110u
#define CHB_FE_GAIN1                0x0114u
#define CHB_FE_GAIN_MASK            0xFFFu
#define CHB_FE_GAIN_RESET           512u
#define CHB_FE_DC_SHIFT             0x0118u
#define CHB_FE_DC_SHIFT_MASK        0xFu
#define CHB_FE_DC_SHIFT_RESET       0x888u
#define CHB_FE_HIST_CFG             0x011Cu
#define CHB_FE_HIST_CFG_LOG2_MASK   0x1Fu
#define CHB_FE_HIST_CFG_RESET       16u
#define CHB_FE_APPLIED_IDX_LO       0x0120u
#define CHB_FE_APPLIED_IDX_HI       0x0124u
#define CHB_FE_HIST_SEQ             0x0128u
#define CHB_RING_WR_WORD_LO         0x012Cu
#define CHB_RING_WR_WORD_HI         0x0130u
#define CHB_RING_WR_WORD_HI_MASK    0xFFFu
#define CHB_RING_OVERRUNS           0x0134u
#define CHB_FE_GAIN2                0x0138u
#define CHB_FE_HIST0                0x0140u
#define CHB_FE_HIST1                0x0160u
#define CHB_FE_HIST2                0x0180u
#define CHB_FE_HIST_BINS            8u
#define CHB_RING2_WR_WORD_LO        0x01A0u
#define CHB_RING2_WR_WORD_HI        0x01A4u
#define CHB_RING2_WR_WORD_HI_MASK   0xFFFu

static inline uint32_t chb_fe_gain(unsigned stream)
{
  return stream == CHB_STREAM_WIDE ? CHB_FE_GAIN2 : CHB_FE_GAIN0 + 4u * stream;
}
static inline uint32_t chb_fe_dc_shift_put(unsigned stream, uint32_t shift)
{
  return CHB_FIELD_PUT(shift, 4u * stream, CHB_FE_DC_SHIFT_MASK);
}
static inline uint32_t chb_fe_hist(unsigned stream, unsigned bin)
{
  return CHB_FE_HIST0 + 0x20u * stream + 4u * bin;
}

/* INTERFERENCE */
#define CHB_ITF_CTRL                0x0200u
#define CHB_ITF_CTRL_BLANK_EN       (1u << 0)
#define CHB_ITF_CTRL_NOTCH0_EN      (1u << 1)
#define CHB_ITF_CTRL_NOTCH1_EN      (1u << 2)
#define CHB_ITF_BLANK               0x0204u
#define CHB_ITF_BLANK_THRESH_SHIFT  0
#define CHB_ITF_BLANK_THRESH_MASK   0xFFu
#define CHB_ITF_BLANK_HOLD_SHIFT    8
#define CHB_ITF_BLANK_HOLD_MASK     0xFFFFu
#define CHB_ITF_NOTCH_MU            0x0208u
#define CHB_ITF_NOTCH_MU0_SHIFT     0
#define CHB_ITF_NOTCH_MU1_SHIFT     4
#define CHB_ITF_NOTCH_MU_MASK       0xFu
#define CHB_ITF_NOTCH_POLE0_SHIFT   8
#define CHB_ITF_NOTCH_POLE1_SHIFT   12
#define CHB_ITF_NOTCH_POLE_MASK     0xFu
#define CHB_ITF_NOTCH_POLE_MIN      2u
#define CHB_ITF_NOTCH_POLE_MAX      10u
#define CHB_ITF_NOTCH_MU_RESET      0x000066AAu
#define CHB_ITF_NOTCH_FREQ0         0x0210u
#define CHB_ITF_NOTCH_FREQ1         0x0214u
#define CHB_ITF_BLANKED             0x0218u
#define CHB_ITF_LOCK                0x021Cu
#define CHB_ITF_STREAM_STRIDE       0x0010u
#define CHB_ITF_SEQ                 0x0230u
#define CHB_ITF_WIDE_NOTCH_FREQ0    0x0240u
#define CHB_ITF_WIDE_NOTCH_FREQ1    0x0244u
#define CHB_ITF_WIDE_BLANKED        0x0248u
#define CHB_ITF_WIDE_LOCK           0x024Cu
#define CHB_ITF_WINDOW              4096u
#define CHB_ITF_WIDE_WINDOW         8192u
static inline uint32_t chb_itf_ctrl(unsigned stream, uint32_t bits)
{
  return bits << (4u * stream);
}
/* The wide stream's status follows ITF_SEQ, one stride further than stream 2 would be. */
static inline uint32_t chb_itf_status(unsigned stream, uint32_t reg)
{
  return stream == CHB_STREAM_WIDE ? reg + (CHB_ITF_WIDE_NOTCH_FREQ0 - CHB_ITF_NOTCH_FREQ0)
                                   : reg + CHB_ITF_STREAM_STRIDE * stream;
}

/* TIME */
#define CHB_TIME_CTRL               0x0300u
#define CHB_TIME_CTRL_EPOCH_EN      (1u << 0)
#define CHB_TIME_CTRL_PPS_EN        (1u << 1)
#define CHB_TIME_STATUS             0x0304u
#define CHB_TIME_STATUS_MEAS_OVERRUNS_SHIFT 0
#define CHB_TIME_STATUS_MEAS_OVERRUNS_MASK  0xFFFFu
#define CHB_TIME_STATUS_OPEN_SHIFT  16
#define CHB_TIME_STATUS_OPEN_MASK   0x3u
#define CHB_TIME_STATUS_NO_EPOCH    (1u << 18)
#define CHB_EPOCH_FIRST_LO          0x0308u
#define CHB_EPOCH_FIRST_HI          0x030Cu
#define CHB_EPOCH_PER_INT           0x0310u
#define CHB_EPOCH_PER_INT_RESET     65470u
#define CHB_EPOCH_PER_FRAC          0x0314u
#define CHB_EPOCH_PER_NUM_SHIFT     0
#define CHB_EPOCH_PER_DEN_SHIFT     16
#define CHB_EPOCH_PER_FRAC_MASK     0xFFFFu
#define CHB_TIME_EPOCH_DONE_LO      0x0318u
#define CHB_TIME_EPOCH_DONE_HI      0x031Cu
#define CHB_TIME_NOW_LO             0x0320u
#define CHB_TIME_NOW_HI             0x0324u
#define CHB_TIME_FRAC               0x0328u
#define CHB_TIME_SUB_STEP           0x032Cu
#define CHB_TIME_SUB_STEP_RESET     0x29E6A76Au
#define CHB_PPS_NEXT_LO             0x0330u
#define CHB_PPS_NEXT_HI             0x0334u
#define CHB_PPS_NEXT_FRAC_SHIFT     16
#define CHB_PPS_PERIOD_INT          0x0338u
#define CHB_PPS_PERIOD_INT_RESET    65470400u
#define CHB_PPS_PERIOD_FRAC         0x033Cu
#define CHB_PPS_WIDTH               0x0340u
#define CHB_PPS_WIDTH_MASK          0x3FFFFFFu
#define CHB_PPS_WIDTH_RESET         40000000u
#define CHB_TMARK_IDX_LO            0x0344u
#define CHB_TMARK_IDX_HI            0x0348u
#define CHB_TMARK_FRAC_SHIFT        16
#define CHB_TMARK_STATUS            0x034Cu
#define CHB_TMARK_STATUS_VALID      (1u << 0)
#define CHB_TMARK_STATUS_OVERFLOW   (1u << 1)
#define CHB_TMARK_STATUS_LOST       (1u << 2)
#define CHB_TMARK_LOST              0x0350u
#define CHB_TMARK_LOST_MASK         0xFFFFu
#define CHB_IDX_HI_MASK             0xFFFFu

/* MEMORY RINGS */
#define CHB_RING_TRK                0x0400u
#define CHB_RING_MEAS               0x0440u
#define CHB_RING_CTRL               0x00u
#define CHB_RING_CTRL_ENABLE        (1u << 0)
#define CHB_RING_CTRL_SIZE_LOG2_SHIFT 8
#define CHB_RING_CTRL_SIZE_LOG2_MASK  0x1Fu
#define CHB_RING_CTRL_RESET         0x00000C00u
#define CHB_RING_BASE_LO            0x04u
#define CHB_RING_BASE_HI            0x08u
#define CHB_RING_BASE_HI_MASK       0xFFu
#define CHB_RING_WR                 0x0Cu
#define CHB_RING_RD                 0x10u
#define CHB_RING_WATERMARK          0x14u
#define CHB_RING_DROPS              0x18u
#define CHB_RING_STATUS             0x1Cu
#define CHB_RING_STATUS_DROPPED     (1u << 0)
#define CHB_RING_STATUS_AXI_ERROR   (1u << 1)
#define CHB_RING_STATUS_FATAL       (1u << 2)
#define CHB_RING_STATUS_IDLE        (1u << 3)

/* SCHEDULER */
#define CHB_SCHED_MIN_RUN           0x0500u
#define CHB_SCHED_MIN_RUN_MASK      0x7Fu
#define CHB_SCHED_MIN_RUN_RESET     8u
#define CHB_STAT_CTRL               0x0504u
#define CHB_STAT_CTRL_CLEAR         (1u << 0)
#define CHB_STAT_CYCLES             0x0508u
#define CHB_STAT_BUSY               0x050Cu
#define CHB_STAT_RUNS               0x0510u
#define CHB_STAT_RUN_HIST           0x0520u
#define CHB_STAT_RUN_HIST_BINS      7u
#define CHB_LOOP_DELAY              0x0540u
#define CHB_LOOP_DELAY_MASK         0xFFFFu
#define CHB_LOOP_DELAY_RESET        1024u
#define CHB_LOOP_DELAY_IGNORED      (1u << 16)

static inline uint32_t chb_stat_run_hist(unsigned bin) { return CHB_STAT_RUN_HIST + 4u * bin; }

/* COMMANDS */
#define CHB_CMD_IDX_LO              0x0600u
#define CHB_CMD_IDX_HI              0x0604u
#define CHB_CMD_CARR_PHASE          0x0608u
#define CHB_CMD_CARR_RATE           0x060Cu
#define CHB_CMD_CODE_PHASE_FRAC     0x0610u
#define CHB_CMD_CODE_PHASE_INT      0x0614u
#define CHB_CMD_CODE_PHASE_INT_SHIFT 0
#define CHB_CMD_CODE_PHASE_INT_MASK  0x3FFFu
#define CHB_CMD_SEC_IDX_SHIFT       16
#define CHB_CMD_SEC_IDX_MASK        0x3FFu
#define CHB_CMD_CODE_RATE           0x0618u
#define CHB_CMD_CODE_RATE_MAX       (1u << 30)
#define CHB_CMD_CODE                0x061Cu
#define CHB_CMD_CODE_LEN_SHIFT      0
#define CHB_CMD_CODE_LEN_MASK       0x3FFFu
#define CHB_CMD_CODE_STREAM_SHIFT   16
#define CHB_CMD_CODE_STREAM_MASK    0x3u
#define CHB_CMD_CODE_SEC_LEN_SHIFT  20
#define CHB_CMD_CODE_SEC_LEN_MASK   0x3FFu
#define CHB_CMD_INT                 0x0620u
#define CHB_CMD_INT_LEN_SHIFT       0
#define CHB_CMD_INT_LEN_MASK        0x1Fu
#define CHB_CMD_INT_SET             (1u << 8)
#define CHB_CMD_INT_RESTART         (1u << 9)
#define CHB_CMD_ISSUE               0x0624u
#define CHB_CMD_ISSUE_CHAN_SHIFT    0
#define CHB_CMD_ISSUE_CHAN_MASK     0x3Fu
#define CHB_CMD_ISSUE_OP_SHIFT      8
#define CHB_CMD_ISSUE_OP_MASK       0x7u
#define CHB_CMD_RESULT              0x0628u
#define CHB_CMD_RESULT_CODE_SHIFT   0
#define CHB_CMD_RESULT_CODE_MASK    0xFu
#define CHB_CMD_RESULT_DISCARD_SHIFT 4
#define CHB_CMD_RESULT_DISCARD_MASK 0x3u
#define CHB_CMD_RESULT_CHAN_SHIFT   8
#define CHB_CMD_RESULT_CHAN_MASK    0x3Fu
#define CHB_CMD_RESULT_OP_SHIFT     16
#define CHB_CMD_RESULT_OP_MASK      0x7u
#define CHB_CMD_RESULT_VALID        (1u << 31)

/* COMMAND OPS */
#define CHB_OP_START                1u
#define CHB_OP_STOP                 2u
#define CHB_OP_UPDATE               3u
#define CHB_OP_CANCEL               4u

/* COMMAND OUTCOMES */
#define CHB_RES_ACCEPTED            0u
#define CHB_RES_LATE                1u
#define CHB_RES_START_OLD           2u
#define CHB_RES_START_EPOCH         3u
#define CHB_RES_SLOT_FULL           4u
#define CHB_RES_QUEUE_FULL          5u
#define CHB_RES_OWNER               6u
#define CHB_RES_STATE               7u
#define CHB_RES_ORDER               8u
#define CHB_RES_STREAM              9u
#define CHB_RES_STALE               10u
#define CHB_RES_RANGE               11u

static inline uint32_t chb_cmd_issue(unsigned chan, unsigned op)
{
  return CHB_FIELD_PUT(chan, CHB_CMD_ISSUE_CHAN_SHIFT, CHB_CMD_ISSUE_CHAN_MASK) |
         CHB_FIELD_PUT(op, CHB_CMD_ISSUE_OP_SHIFT, CHB_CMD_ISSUE_OP_MASK);
}
static inline uint32_t chb_cmd_code(unsigned code_len, unsigned stream, unsigned sec_len)
{
  return CHB_FIELD_PUT(code_len, CHB_CMD_CODE_LEN_SHIFT, CHB_CMD_CODE_LEN_MASK) |
         CHB_FIELD_PUT(stream, CHB_CMD_CODE_STREAM_SHIFT, CHB_CMD_CODE_STREAM_MASK) |
         CHB_FIELD_PUT(sec_len - 1u, CHB_CMD_CODE_SEC_LEN_SHIFT, CHB_CMD_CODE_SEC_LEN_MASK);
}

/* ACQUISITION */
#define CHB_ACQ_CTRL                0x0700u
#define CHB_ACQ_CTRL_START          (1u << 0)
#define CHB_ACQ_CTRL_ABORT          (1u << 1)
#define CHB_ACQ_CTRL_FLUSH          (1u << 2)
#define CHB_ACQ_STATUS              0x0704u
#define CHB_ACQ_STATUS_BUSY         (1u << 0)
#define CHB_ACQ_STATUS_DONE         (1u << 1)
#define CHB_ACQ_STATUS_ERROR_SHIFT  4
#define CHB_ACQ_STATUS_ERROR_MASK   0xFu
#define CHB_ACQ_STATUS_DETECTED     (1u << 8)
#define CHB_ACQ_STATUS_REFUSAL_SHIFT 12
#define CHB_ACQ_STATUS_REFUSAL_MASK 0xFu
#define CHB_ACQ_ERR_OVERRUN         2u
#define CHB_ACQ_ERR_BREAK           3u
#define CHB_ACQ_ERR_ABORTED         4u
#define CHB_ACQ_ERR_PERIOD          5u
#define CHB_ACQ_REFUSED_BUSY        1u
#define CHB_ACQ_REFUSED_SIZE        2u
#define CHB_ACQ_REFUSED_RANGE       3u
#define CHB_ACQ_REFUSED_OLD         4u
#define CHB_ACQ_REFUSED_AHEAD       5u
#define CHB_ACQ_REFUSED_STREAM      6u
#define CHB_ACQ_REFUSED_STEP        7u
#define CHB_ACQ_REFUSED_GRID        8u
#define CHB_ACQ_CAP_IDX_LO          0x0708u
#define CHB_ACQ_CAP_IDX_HI          0x070Cu
#define CHB_ACQ_CODE                0x0710u
#define CHB_ACQ_CODE_MEMORY         (1u << 0)
#define CHB_ACQ_CODE_BOC            (1u << 1)
#define CHB_ACQ_CODE_STREAM_SHIFT   2
#define CHB_ACQ_CODE_STREAM_MASK    0x3u
#define CHB_ACQ_CODE_SIZE_SHIFT     4
#define CHB_ACQ_CODE_SIZE_MASK      0x3u
#define CHB_ACQ_CODE_LEN_SHIFT      16
#define CHB_ACQ_CODE_LEN_MASK       0x3FFFu
#define CHB_ACQ_G1                  0x0714u
#define CHB_ACQ_G2                  0x0718u
#define CHB_ACQ_GOUT                0x071Cu
#define CHB_ACQ_MEM                 0x0720u
#define CHB_ACQ_DEC_STEP            0x0724u
#define CHB_ACQ_DEC_STEP_MIN        0x1000u
#define CHB_ACQ_QUANT               0x0728u
#define CHB_ACQ_DOPP_START          0x072Cu
#define CHB_ACQ_DOPP_STEP           0x0730u
#define CHB_ACQ_SEARCH              0x0734u
#define CHB_ACQ_SEARCH_DOPP_SHIFT   0
#define CHB_ACQ_SEARCH_DOPP_MASK    0x7Fu
#define CHB_ACQ_SEARCH_PHASES_SHIFT 8
#define CHB_ACQ_SEARCH_PHASES_MASK  0x3u
#define CHB_ACQ_SEARCH_COH_SHIFT    12
#define CHB_ACQ_SEARCH_COH_MASK     0xFu
#define CHB_ACQ_SEARCH_NONCOH_SHIFT 16
#define CHB_ACQ_SEARCH_NONCOH_MASK  0x1Fu
#define CHB_ACQ_THRESH              0x0738u
#define CHB_ACQ_THRESH_LEVEL_SHIFT  0
#define CHB_ACQ_THRESH_LEVEL_MASK   0xFFFFu
#define CHB_ACQ_THRESH_M_SHIFT      16
#define CHB_ACQ_THRESH_N_SHIFT      20
#define CHB_ACQ_THRESH_MN_MASK      0xFu
#define CHB_ACQ_CHIP_RATE           0x073Cu
#define CHB_ACQ_CARR_CENTER         0x0740u
#define CHB_ACQ_AID                 0x0744u
#define CHB_ACQ_HANDOFF             0x0748u
#define CHB_ACQ_HANDOFF_CHAN_SHIFT  0
#define CHB_ACQ_HANDOFF_CHAN_MASK   0x3Fu
#define CHB_ACQ_HANDOFF_ENABLE      (1u << 8)
#define CHB_ACQ_HANDOFF_INT_SHIFT   9
#define CHB_ACQ_HANDOFF_INT_MASK    0x1Fu
#define CHB_ACQ_HANDOFF_LEAD_SHIFT  16
#define CHB_ACQ_HANDOFF_LEAD_MASK   0xFFFFu
#define CHB_ACQ_EXCL                0x074Cu
#define CHB_ACQ_CYCLES              0x0750u
#define CHB_ACQ_CACHE               0x0754u
#define CHB_ACQ_SHORT               0x0758u
#define CHB_ACQ_RESULT              0x0780u
#define CHB_ACQ_RESULT_WORDS        10u

static inline uint32_t chb_acq_result(unsigned word, unsigned half)
{
  return CHB_ACQ_RESULT + 8u * word + 4u * half;
}

/* LOOP ENGINE */
#define CHB_LOOP_BASE               0x0800u
#define CHB_LOOP_STRIDE             0x10u
#define CHB_LOOP_CFG                0x0u
#define CHB_LOOP_CFG_CARR_ORDER_SHIFT 0
#define CHB_LOOP_CFG_CARR_ORDER_MASK  0x3u
#define CHB_LOOP_CFG_FLL            (1u << 2)
#define CHB_LOOP_CFG_COHERENT       (1u << 3)
#define CHB_LOOP_CFG_CODE_ORDER2    (1u << 4)
#define CHB_LOOP_CFG_MEAN_LEN_SHIFT 8
#define CHB_LOOP_CFG_MEAN_LEN_MASK  0xFu
#define CHB_LOOP_CFG_PRESCALE_SHIFT 12
#define CHB_LOOP_CFG_PRESCALE_MASK  0xFu
#define CHB_LOOP_CFG_BIT_PERIOD_SHIFT 16
#define CHB_LOOP_CFG_BIT_PERIOD_MASK  0x1Fu
#define CHB_LOOP_CFG_RESET          0x00130A02u
#define CHB_LOOP_CN0_OFS            0x4u
#define CHB_LOOP_CN0_OFS_RESET      7680u
#define CHB_LOOP_STATUS             0x8u
#define CHB_LOOP_STATUS_PHASE_LOCK  (1u << 0)
#define CHB_LOOP_STATUS_CODE_LOCK   (1u << 1)
#define CHB_LOOP_STATUS_FREEWHEEL   (1u << 2)
#define CHB_LOOP_STATUS_BS_VALID    (1u << 3)
#define CHB_LOOP_STATUS_BS_OFFSET_SHIFT 4
#define CHB_LOOP_STATUS_BS_OFFSET_MASK  0x1Fu
#define CHB_LOOP_STATUS_LOCK_LOST   (1u << 9)
#define CHB_LOOP_STATUS_REFUSED     (1u << 10)
#define CHB_LOOP_STATUS_CN0_SHIFT   16

#define CHB_LOOP_LOCK               0x0C00u
#define CHB_LOOP_LOCK_RESET         0x10101000u
#define CHB_LOOP_CN0_CFG            0x0C04u
#define CHB_LOOP_CN0_CFG_RESET      0x00051A00u
#define CHB_LOOP_BSYNC              0x0C08u
#define CHB_LOOP_BSYNC_RESET        16u
#define CHB_LOOP_LOST_LO            0x0C10u
#define CHB_LOOP_LOST_HI            0x0C14u
#define CHB_LOOP_SS_CTRL            0x0C20u
#define CHB_LOOP_SS_CTRL_CHAN_MASK  0x3Fu
#define CHB_LOOP_SS_CTRL_LEN_SHIFT  8
#define CHB_LOOP_SS_CTRL_LEN_MASK   0x3FFu
#define CHB_LOOP_SS_CTRL_START      (1u << 31)
#define CHB_LOOP_SS_STATUS          0x0C2Cu
#define CHB_LOOP_SS_STATUS_BUSY     (1u << 0)
#define CHB_LOOP_SS_STATUS_DONE     (1u << 1)
#define CHB_LOOP_SS_STATUS_VALID    (1u << 2)
#define CHB_LOOP_SS_STATUS_TIE      (1u << 3)
#define CHB_LOOP_SS_STATUS_OFFSET_SHIFT 8
#define CHB_LOOP_SS_STATUS_OFFSET_MASK  0x3FFu
#define CHB_LOOP_SS_STATUS_METRIC_SHIFT 20
#define CHB_LOOP_SS_STATUS_METRIC_MASK  0xFFFu
#define CHB_LOOP_SS_INFO            0x0C30u
#define CHB_LOOP_SS_INFO_SEC_MASK   0x3FFu
#define CHB_LOOP_SS_INFO_HC_SHIFT   16
#define CHB_LOOP_SS_INFO_HC_MASK    0x7FFu
#define CHB_LOOP_HIST_LEN           1024u

/* Vector tracking */
#define CHB_VEC_STATUS              0x0C40u
#define CHB_VEC_STATUS_HELD_MASK    0x7u
#define CHB_VEC_STATUS_BUSY         (1u << 3)
#define CHB_VEC_STATUS_RESULT_SHIFT 4
#define CHB_VEC_STATUS_RESULT_MASK  0xFu
#define CHB_VEC_ACCEPTED            0u
#define CHB_VEC_LATE                1u
#define CHB_VEC_STREAM              2u
#define CHB_VEC_FULL                3u
#define CHB_VEC_BUSY                4u
#define CHB_VEC_AGE                 0x0C44u
#define CHB_VEC_AGE_MASK            0xFFFFFFu
#define CHB_VEC_AGE_RESET           2618816u
#define CHB_VEC_COMMIT_LO           0x0C48u
#define CHB_VEC_COMMIT_HI           0x0C4Cu
#define CHB_VEC_COMMIT_HI_MASK      0xFFFFu
#define CHB_VEC_RATE                0x0C50u
#define CHB_VEC_SLOPE               0x0C60u
#define CHB_VEC_CODE                0x0C70u
#define CHB_VEC_TERMS               4u
#define CHB_VEC_SETS                4u
#define CHB_VEC_SWEEP_CYCLES        1100u

/* Geometry table: row of eight words per channel */
#define CHB_VEC_GEOM_BASE           0x1800u
#define CHB_VEC_GEOM_STRIDE         0x20u
#define CHB_VEC_GEOM_BC             0u
#define CHB_VEC_GEOM_BP             1u
#define CHB_VEC_GEOM_SC             2u
#define CHB_VEC_GEOM_SP             3u
#define CHB_VEC_GEOM_G0             4u

static inline uint32_t chb_vec_geom(unsigned chan, unsigned k)
{
  return CHB_VEC_GEOM_BASE + CHB_VEC_GEOM_STRIDE * chan + 4u * k;
}

/* Coefficients: 15:0 signed mantissa, 21:16 shift */
#define CHB_LOOP_K_BASE             0x1000u
#define CHB_LOOP_K_STRIDE           0x20u
#define CHB_LOOP_K_C0               0u
#define CHB_LOOP_K_C1               1u
#define CHB_LOOP_K_C2               2u
#define CHB_LOOP_K_F0               3u
#define CHB_LOOP_K_F1               4u
#define CHB_LOOP_K_D0               5u
#define CHB_LOOP_K_D1               6u
#define CHB_LOOP_K_A                7u

static inline uint32_t chb_loop_reg(unsigned chan, uint32_t reg)
{
  return CHB_LOOP_BASE + CHB_LOOP_STRIDE * chan + reg;
}

static inline uint32_t chb_loop_coef(unsigned chan, unsigned k)
{
  return CHB_LOOP_K_BASE + CHB_LOOP_K_STRIDE * chan + 4u * k;
}

static inline uint32_t chb_loop_coef_value(int mantissa, unsigned shift)
{
  return ((shift & 0x3Fu) << 16) | ((uint32_t)mantissa & 0xFFFFu);
}

/* CHANNELS */
#define CHB_CH_BASE                 0x2000u
#define CHB_CH_STRIDE               0x20u
#define CHB_CH_CFG                  0x00u
#define CHB_CH_CFG_MODE_MEM         (1u << 0)
#define CHB_CH_CFG_SEC_EN           (1u << 1)
#define CHB_CH_CFG_BOC_EN           (1u << 2)
#define CHB_CH_CFG_OWNER_LOOP       (1u << 3)
#define CHB_CH_CFG_VEC_SHIFT        4
#define CHB_CH_CFG_VEC_MASK         0x3u
#define CHB_CH_CFG_VEC_OFF          0u
#define CHB_CH_CFG_VEC_CODE         1u
#define CHB_CH_CFG_VEC_BOTH         2u
#define CHB_CH_CFG_SHORT_SHIFT      16
#define CHB_CH_CFG_SHORT_MASK       0x3FFFu
#define CHB_CH_G1                   0x04u
#define CHB_CH_G2                   0x08u
#define CHB_CH_LFSR_FB_SHIFT        0
#define CHB_CH_LFSR_INIT_SHIFT      16
#define CHB_CH_LFSR_MASK            0x3FFFu
#define CHB_CH_GOUT                 0x0Cu
#define CHB_CH_GOUT_G1_SHIFT        0
#define CHB_CH_GOUT_G2_SHIFT        16
#define CHB_CH_MEM                  0x10u
#define CHB_CH_SEC                  0x14u
#define CHB_CH_BASE_WORD_MASK       0x1FFFu
#define CHB_CH_SPACING              0x18u
#define CHB_CH_SPACING_MASK         0xFFFFu
#define CHB_CH_SPACING_RESET        16384u
#define CHB_CH_SPACING_MIN          1638u
#define CHB_CH_SPACING_MAX          32768u
#define CHB_CH_STATUS               0x1Cu
#define CHB_CH_STATUS_STATE_SHIFT   0
#define CHB_CH_STATUS_STATE_MASK    0x3u
#define CHB_CH_STATE_IDLE           0u
#define CHB_CH_STATE_ARMED          1u
#define CHB_CH_STATE_ACTIVE         2u
#define CHB_CH_STATUS_GEN_SHIFT     2
#define CHB_CH_STATUS_GEN_MASK      0xFu
#define CHB_CH_STATUS_REFUSED_SHIFT 8
#define CHB_CH_STATUS_REFUSED_MASK  0x7FFu
#define CHB_CH_STATUS_OVERRUN       (1u << 24)
#define CHB_CH_STATUS_BREAK         (1u << 25)
#define CHB_CH_STATUS_CFG_IGNORED   (1u << 26)
#define CHB_CH_STATUS_DISCARD_SHIFT 27
#define CHB_CH_STATUS_DISCARD_MASK  0x7u

static inline uint32_t chb_ch_reg(unsigned chan, uint32_t reg)
{
  return CHB_CH_BASE + CHB_CH_STRIDE * chan + reg;
}
/* Reason code c (1 to 11) sits at CH_STATUS bit 7 + c. */
static inline uint32_t chb_ch_status_refused(unsigned code) { return 1u << (7u + code); }

/* CODE RAM WINDOW */
#define CHB_CRAM_BASE               0x10000u
#define CHB_CRAM_WORDS              8192u

static inline uint32_t chb_cram_word(unsigned word) { return CHB_CRAM_BASE + 4u * word; }

/* MEMORY RECORDS */
#define CHB_REC_DUMP                0x01u
#define CHB_REC_EPOCH               0x02u
#define CHB_REC_ACQ                 0x03u
#define CHB_REC_TMARK               0x04u
#define CHB_REC_LOOP                0x05u
#define CHB_REC_LOST                0xFFu
#define CHB_REC_DUMP_WORDS          10u
#define CHB_REC_EPOCH_WORDS         194u
#define CHB_REC_ACQ_WORDS           10u  /* plus one word for each dwell run */
#define CHB_REC_TMARK_WORDS         2u
#define CHB_REC_LOOP_WORDS          4u

/* Loop record word 3: vector mode 24:23, set used 25, its slot 27:26, stale 28 */
#define CHB_LOOP_REC_VEC_MODE_SHIFT 23
#define CHB_LOOP_REC_VEC_MODE_MASK  0x3u
#define CHB_LOOP_REC_VEC_USED       (1u << 25)
#define CHB_LOOP_REC_VEC_SET_SHIFT  26
#define CHB_LOOP_REC_VEC_SET_MASK   0x3u
#define CHB_LOOP_REC_VEC_STALE      (1u << 28)

static inline unsigned chb_rec_type(uint64_t header) { return (unsigned)(header & 0xFFu); }
static inline unsigned chb_rec_words(uint64_t header) { return (unsigned)((header >> 8) & 0xFFFu); }
static inline unsigned chb_rec_seq(uint64_t header) { return (unsigned)((header >> 32) & 0xFFFFu); }
static inline unsigned chb_rec_info(uint64_t header) { return (unsigned)(header >> 48); }

/* Dump record word 0 (the header) bits 61:60, epoch entry word 0 bit 47 and word 2 bit 32 */
#define CHB_DUMP_STREAM_SHIFT       60
#define CHB_DUMP_STREAM_MASK        0x3u
#define CHB_EPOCH_STREAM0_SHIFT     47
#define CHB_EPOCH_STREAM1_SHIFT     32
static inline unsigned chb_dump_stream(uint64_t header)
{
  return (unsigned)(header >> CHB_DUMP_STREAM_SHIFT) & CHB_DUMP_STREAM_MASK;
}
static inline unsigned chb_epoch_entry_stream(uint64_t word0, uint64_t word2)
{
  return (unsigned)(((word0 >> CHB_EPOCH_STREAM0_SHIFT) & 1u) |
                    (((word2 >> CHB_EPOCH_STREAM1_SHIFT) & 1u) << 1));
}

/* Acquisition result record word 1 bits 49:48 */
#define CHB_ACQ_REC_STREAM_SHIFT    48
#define CHB_ACQ_REC_STREAM_MASK     0x3u
static inline unsigned chb_acq_rec_stream(uint64_t word1)
{
  return (unsigned)(word1 >> CHB_ACQ_REC_STREAM_SHIFT) & CHB_ACQ_REC_STREAM_MASK;
}

#endif
