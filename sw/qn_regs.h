/* Quadrant-NPU register map, command encoding and cause codes */
#ifndef QN_REGS_H
#define QN_REGS_H

/* APB register offsets, with access type and reset value. Unlisted offsets answer with PSLVERR. */
#define QN_REG_ID             0x000u /* RO   0x514E0100 */
#define QN_REG_CTRL           0x004u /* RW, write-one pulses, 0 */
#define QN_REG_STATUS         0x008u /* RO   0 */
#define QN_REG_RING_BASE_LO   0x010u /* RW   0 */
#define QN_REG_RING_BASE_HI   0x014u /* RW   0 */
#define QN_REG_RING_LOG2      0x018u /* RW   4 */
#define QN_REG_RING_HEAD      0x01Cu /* RW   0, a write is the doorbell */
#define QN_REG_RING_TAIL      0x020u /* RW   0, only while CTRL.ENABLE is 0 */
#define QN_REG_ERR_INDEX      0x024u /* RO   0 */
#define QN_REG_ERR_CAUSE      0x028u /* RO   0 */
#define QN_REG_IRQ_STATUS     0x030u /* W1C  0 */
#define QN_REG_IRQ_ENABLE     0x034u /* RW   0 */
#define QN_REG_LS_EXP         0x040u /* RW   16, held until the next STEP_BEGIN */
#define QN_REG_LS_MIN         0x044u /* RW   0, held until the next STEP_BEGIN */
#define QN_REG_LS_MAX         0x048u /* RW   24, held until the next STEP_BEGIN */
#define QN_REG_LS_INTERVAL    0x04Cu /* RW   1000, held until the next STEP_BEGIN */
#define QN_REG_LS_CLEAN       0x050u /* RO   0 */
#define QN_REG_CLIP           0x054u /* RW   0x7F800000 */
#define QN_REG_REC_BASE_LO    0x058u /* RW   0 */
#define QN_REG_REC_BASE_HI    0x05Cu /* RW   0 */
#define QN_REG_REC_LOG2       0x060u /* RW   0 */
#define QN_REG_STEP_COUNT     0x064u /* RO   0 */
#define QN_REG_SKIP_STEP      0x068u /* RO   0 */
#define QN_REG_H_STEP         0x070u /* RO   0 */
#define QN_REG_H_NORM         0x074u /* RO   0 */
#define QN_REG_H_NONFINITE    0x078u /* RO   0 */
#define QN_REG_H_FLAGS        0x07Cu /* RO   0 */
#define QN_REG_PERF_CTRL      0x080u /* write-one pulse, reads 0 */
#define QN_REG_PERF_CYC_LO    0x084u /* RO   0, read LO before HI */
#define QN_REG_PERF_CYC_HI    0x088u /* RO   0 */
#define QN_REG_PERF_BUSY_LO   0x08Cu /* RO   0 */
#define QN_REG_PERF_BUSY_HI   0x090u /* RO   0 */
#define QN_REG_PERF_MAC_LO    0x094u /* RO   0 */
#define QN_REG_PERF_MAC_HI    0x098u /* RO   0 */

#define QN_ID_VALUE           0x514E0100u

/* CTRL */
#define QN_CTRL_ENABLE        (1u << 0)
#define QN_CTRL_ABORT         (1u << 1)
#define QN_CTRL_SOFT_RESET    (1u << 2)
#define QN_CTRL_HALT_CLEAR    (1u << 3)
#define QN_CTRL_PEND_CLEAR    (1u << 4)

/* STATUS */
#define QN_STAT_BUSY          (1u << 0)
#define QN_STAT_IN_STEP       (1u << 1)
#define QN_STAT_HALTED        (1u << 2)
#define QN_STAT_SOFT_RESET    (1u << 3)
#define QN_STAT_PENDING       (1u << 4)
#define QN_STAT_STEP_FAULTED  (1u << 5)
#define QN_STAT_COMMITTING    (1u << 6)

/* RING_BASE, RING_LOG2, RING_HEAD, RING_TAIL */
#define QN_RING_BASE_ALIGN    256u
#define QN_RING_BASE_LO_MASK  0xFFFFFF00u
#define QN_RING_BASE_HI_MASK  0xFFu
#define QN_RING_LOG2_MIN      4u
#define QN_RING_LOG2_MAX      16u
#define QN_RING_INDEX_MASK    0xFFFFu

/* REC_BASE, REC_LOG2 */
#define QN_REC_BASE_ALIGN     32u
#define QN_REC_BASE_LO_MASK   0xFFFFFFE0u
#define QN_REC_BASE_HI_MASK   0xFFu
#define QN_REC_LOG2_MAX       12u

/* ERR_CAUSE, loss-scale registers */
#define QN_ERR_CAUSE_MASK     0xFFu
#define QN_LS_EXP_MASK        0xFFu
#define QN_LS_EXP_FLOOR       (-126)
#define QN_LS_EXP_CEIL        127
#define QN_LS_INTERVAL_MASK   0xFFFFu
#define QN_LS_CLEAN_MASK      0xFFFFu

/* PERF_CTRL */
#define QN_PERF_CLEAR         (1u << 0)

/* IRQ_STATUS and IRQ_ENABLE */
#define QN_IRQ_STEP_DONE      (1u << 0)
#define QN_IRQ_STEP_SKIPPED   (1u << 1)
#define QN_IRQ_ERROR          (1u << 2)
#define QN_IRQ_FETCH_HALT     (1u << 3)
#define QN_IRQ_IDLE           (1u << 4)
#define QN_IRQ_SOFT_RESET     (1u << 5)
#define QN_IRQ_ALL            0x3Fu

/* H_FLAGS */
#define QN_HF_SKIPPED         (1u << 0)
#define QN_HF_CAUSE_SHIFT     8
#define QN_HF_CAUSE_MASK      0x3Fu
#define QN_HF_EXP_SHIFT       16
#define QN_HF_EXP_MASK        0xFFu
#define QN_HF_NEXT_EXP_SHIFT  24
#define QN_SKIP_NONFINITE     (1u << 0)
#define QN_SKIP_OVERFLOW      (1u << 1)
#define QN_SKIP_FAULT         (1u << 2)
#define QN_SKIP_PENDING       (1u << 3)
#define QN_SKIP_TABLE         (1u << 4)
#define QN_SKIP_GRAD_READ     (1u << 5)

/* reset values */
#define QN_LS_EXP_RESET       16
#define QN_LS_MIN_RESET       0
#define QN_LS_MAX_RESET       24
#define QN_LS_INTERVAL_RESET  1000
#define QN_CLIP_RESET         0x7F800000u
#define QN_RING_LOG2_RESET    4
#define QN_REC_LOG2_RESET     0

/* error causes (ERR_CAUSE) */
#define QN_CAUSE_NONE          0x00u
#define QN_CAUSE_OPCODE        0x01u
#define QN_CAUSE_SPAD_EXTENT   0x02u
#define QN_CAUSE_MEM_EXTENT    0x03u
#define QN_CAUSE_KERNEL        0x04u
#define QN_CAUSE_ALIGN         0x05u
#define QN_CAUSE_MASTER_WRITE  0x06u
#define QN_CAUSE_FIELD         0x07u
#define QN_CAUSE_STEP_NESTED   0x08u
#define QN_CAUSE_COMMIT_NOSTEP 0x09u
#define QN_CAUSE_COMMIT_TABLE  0x0Au
#define QN_CAUSE_AXI_SLVERR    0x10u
#define QN_CAUSE_AXI_DECERR    0x11u
#define QN_CAUSE_FETCH_SLVERR  0x12u
#define QN_CAUSE_FETCH_DECERR  0x13u
#define QN_CAUSE_REC_WRITE     0x14u
#define QN_CAUSE_ABORT         0x18u

/* opcodes */
#define QN_OP_NOP          0x00u
#define QN_OP_LOAD         0x01u
#define QN_OP_LOAD_CVT     0x02u
#define QN_OP_STORE        0x03u
#define QN_OP_STORE_CVT    0x04u
#define QN_OP_CONV_FWD     0x10u
#define QN_OP_CONV_BWD     0x11u
#define QN_OP_CONV_WGRAD   0x12u
#define QN_OP_FC_FWD       0x18u
#define QN_OP_FC_BWD       0x19u
#define QN_OP_OUTER        0x1Au
#define QN_OP_BIAS_ADD     0x20u
#define QN_OP_BIAS_GRAD    0x21u
#define QN_OP_RELU         0x22u
#define QN_OP_RELU_BWD     0x23u
#define QN_OP_SIGMOID      0x24u
#define QN_OP_SIGMOID_BWD  0x25u
#define QN_OP_MAXPOOL      0x26u
#define QN_OP_MAXPOOL_BWD  0x27u
#define QN_OP_AVGPOOL      0x28u
#define QN_OP_AVGPOOL_BWD  0x29u
#define QN_OP_MSE_GRAD     0x2Au
#define QN_OP_SCALE        0x2Bu
#define QN_OP_CVT          0x2Cu
#define QN_OP_ADD          0x2Du
#define QN_OP_STEP_BEGIN   0x30u
#define QN_OP_COMMIT       0x31u

/* field positions (bit offset within the 128-bit command, width) */
#define QN_F_OP             0, 8
#define QN_F_DMA_FMT        8, 2
#define QN_F_DMA_LEN0      10, 6
#define QN_F_DMA_SPAD      16, 13
#define QN_F_DMA_MEM       32, 35
#define QN_F_DMA_LEN1      67, 6
#define QN_F_DMA_LEN2      73, 6
#define QN_F_DMA_MSTR1     79, 16
#define QN_F_DMA_MSTR2     95, 16
#define QN_F_DMA_SSTR1    111, 8
#define QN_F_DMA_SSTR2    119, 9
#define QN_F_ARR_EDGE       8, 4
#define QN_F_ARR_PAD       12, 3
#define QN_F_ARR_FP32      15, 1
#define QN_F_ARR_A         16, 13
#define QN_F_ARR_B         29, 13
#define QN_F_ARR_C         42, 13
#define QN_F_ARR_ACC       55, 1
#define QN_F_CONV_CIN      56, 6
#define QN_F_CONV_COUT     62, 6
#define QN_F_CONV_H        68, 6
#define QN_F_CONV_W        74, 6
#define QN_F_CONV_K        80, 4
#define QN_F_FC_IMG        56, 4
#define QN_F_FC_IN         60, 10
#define QN_F_FC_OUT        70, 10
#define QN_F_VEC_A_FP32     8, 1
#define QN_F_VEC_B_FP32     9, 1
#define QN_F_VEC_C_FP32    10, 1
#define QN_F_VEC_A         16, 13
#define QN_F_VEC_B         29, 13
#define QN_F_VEC_C         42, 13
#define QN_F_VEC_CH        56, 8
#define QN_F_VEC_H         64, 6
#define QN_F_VEC_W         70, 6
#define QN_F_VEC_IMM       96, 32
#define QN_F_COMMIT_TABLE  16, 13
#define QN_F_COMMIT_COUNT  32, 8
#define QN_F_TAB_GRAD       0, 13
#define QN_F_TAB_MASTER    16, 13
#define QN_F_TAB_COPY      32, 13
#define QN_F_TAB_COUNT     64, 15
#define QN_F_TAB_ETA       96, 32

#define QN_EDGE_TOP        (1u << 0)
#define QN_EDGE_BOTTOM     (1u << 1)
#define QN_EDGE_LEFT       (1u << 2)
#define QN_EDGE_RIGHT      (1u << 3)

#define QN_FMT_BF16        0u
#define QN_FMT_FP32        1u
#define QN_FMT_RAW         2u

#endif
