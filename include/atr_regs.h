#ifndef ATR_REGS_H
#define ATR_REGS_H

/* REGISTER OFFSETS (bytes from the base of the AXI4-Lite window) */
#define ATR_REG_ID               0x0000u
#define ATR_REG_VERSION          0x0004u
#define ATR_REG_BUILD            0x0008u
#define ATR_REG_STATUS           0x0010u
#define ATR_REG_CLOCK_SCALE      0x0020u
#define ATR_REG_MAX_RTT          0x0024u
#define ATR_REG_SEQ_AHEAD        0x0028u
#define ATR_REG_CLASS_QUANTUM(c) (0x0040u + 4u * (unsigned)(c))
#define ATR_REG_IRQ_STATUS       0x0080u
#define ATR_REG_IRQ_ENABLE       0x0084u
#define ATR_REG_CMD_ARG0         0x0100u
#define ATR_REG_CMD_ARG1         0x0104u
#define ATR_REG_CMD_ARG2         0x0108u
#define ATR_REG_CMD_PUSH         0x010Cu
#define ATR_REG_CMD_STATUS       0x0110u
#define ATR_REG_CPL_DATA         0x0120u
#define ATR_REG_CPL_STATUS       0x0124u
#define ATR_REG_PROFILE_COMMIT   0x0200u
#define ATR_REG_COUNTER(i)       ((unsigned)(i) < 32u ? 0x0400u + 4u * (unsigned)(i) \
                                  : 0x0500u + 4u * ((unsigned)(i) - 32u))
#define ATR_REG_COUNTER_CLEAR    0x0480u
#define ATR_REG_SHADOW(p, w)     (0x1000u + 64u * (unsigned)(p) + (unsigned)(w))
#define ATR_REG_ACTIVE(p, w)     (0x2000u + 64u * (unsigned)(p) + (unsigned)(w))

/* EVENT RING AND TELEMETRY */
#define ATR_REG_RING_BASE_LO     0x0340u
#define ATR_REG_RING_BASE_HI     0x0344u
#define ATR_REG_RING_SIZE        0x0348u
#define ATR_REG_RING_CTRL        0x034Cu
#define ATR_REG_RING_PROD        0x0350u
#define ATR_REG_RING_CONS        0x0354u
#define ATR_REG_RING_INDEX_LO    0x0358u
#define ATR_REG_RING_INDEX_HI    0x035Cu
#define ATR_REG_COAL_COUNT       0x0360u
#define ATR_REG_COAL_TIME_NS     0x0364u
#define ATR_REG_COAL_MIN_NS      0x0368u
#define ATR_REG_RING_STATUS      0x036Cu
#define ATR_REG_TEL_MATCH        0x03C0u
#define ATR_REG_TEL_MASK         0x03C4u
#define ATR_REG_TEL_SAMPLE       0x03C8u
#define ATR_REG_TEL_HIST_SEL     0x03CCu
#define ATR_REG_TEL_HIST_DATA    0x03D0u
#define ATR_REG_TEL_CLEAR        0x03D4u

#define ATR_ID_VALUE             0x41545243u
#define ATR_VERSION_VALUE        0x00010000u
#define ATR_NUM_CLASSES          8u
#define ATR_NUM_COUNTERS         64u
#define ATR_NUM_PROFILES         16u
#define ATR_QUEUE_DEPTH          16u

/* FIELDS
 * Masks are in place: (reg & X_MASK) >> X_SHIFT gives the field. */
#define ATR_BUILD_PATHS_SHIFT          0u
#define ATR_BUILD_PATHS_MASK           0x0000000Fu
#define ATR_BUILD_FLOW_SPACE_LOG2_SHIFT 4u
#define ATR_BUILD_FLOW_SPACE_LOG2_MASK 0x000001F0u
#define ATR_BUILD_FLOWS_LOG2_SHIFT     9u
#define ATR_BUILD_FLOWS_LOG2_MASK      0x00001E00u
#define ATR_BUILD_SPILL                0x00010000u
#define ATR_BUILD_PATH_UNIT            0x00020000u
#define ATR_BUILD_TELEMETRY            0x00040000u

#define ATR_STATUS_INIT_DONE           0x00000001u

#define ATR_CLOCK_SCALE_RESET          0x00624DD3u
#define ATR_MAX_RTT_MASK               0x00FFFFFFu
#define ATR_SEQ_AHEAD_MASK             0x0000FFFFu
#define ATR_CLASS_QUANTUM_MASK         0x000FFFFFu

#define ATR_IRQ_COMPLETION             0x00000001u
#define ATR_IRQ_CMD_OVERFLOW           0x00000002u
#define ATR_IRQ_RING                   0x00000004u
#define ATR_IRQ_RING_ERROR             0x00000008u
#define ATR_IRQ_HOST_ERROR             0x00000010u

#define ATR_CMD_ARG0_FLOW_SHIFT        0u
#define ATR_CMD_ARG0_FLOW_MASK         0x0000FFFFu
#define ATR_CMD_ARG0_GEN_SHIFT         16u
#define ATR_CMD_ARG0_GEN_MASK          0x00FF0000u
#define ATR_CMD_ARG0_PROFILE_SHIFT     24u
#define ATR_CMD_ARG0_PROFILE_MASK      0x0F000000u
#define ATR_CMD_ARG0_CLASS_SHIFT       28u
#define ATR_CMD_ARG0_CLASS_MASK        0x70000000u
#define ATR_CMD_ARG1_PATHS_SHIFT       0u
#define ATR_CMD_ARG1_PATHS_MASK        0x0000000Fu
#define ATR_CMD_ARG1_TAG_SHIFT         8u
#define ATR_CMD_ARG1_TAG_MASK          0x0000FF00u
#define ATR_CMD_ARG1_SEED_SHIFT        16u
#define ATR_CMD_ARG1_SEED_MASK         0xFFFF0000u
#define ATR_CMD_ARG2_WEIGHT_SHIFT(p)   (4u * (unsigned)(p))
#define ATR_CMD_ARG2_WEIGHT_MASK(p)    (0xFu << ATR_CMD_ARG2_WEIGHT_SHIFT(p))
#define ATR_CMD_PUSH_OP_MASK           0x00000003u

#define ATR_CMD_STATUS_COUNT_MASK      0x0000001Fu
#define ATR_CMD_STATUS_FULL            0x00000100u

#define ATR_CPL_DATA_VALID             0x00000001u
#define ATR_CPL_DATA_STATUS_SHIFT      1u
#define ATR_CPL_DATA_STATUS_MASK       0x0000000Eu
#define ATR_CPL_DATA_OP_SHIFT          4u
#define ATR_CPL_DATA_OP_MASK           0x00000030u
#define ATR_CPL_DATA_TAG_SHIFT         8u
#define ATR_CPL_DATA_TAG_MASK          0x0000FF00u
#define ATR_CPL_DATA_FLOW_SHIFT        16u
#define ATR_CPL_DATA_FLOW_MASK         0xFFFF0000u
#define ATR_CPL_STATUS_COUNT_MASK      0x0000001Fu

#define ATR_RING_BASE_LO_MASK          0xFFFFFFE0u
#define ATR_RING_INDEX_LO_MASK         0xFFFFFFFCu
#define ATR_RING_SIZE_MASK             0x0000001Fu
#define ATR_RING_SIZE_MIN              4u
#define ATR_RING_SIZE_MAX              16u
#define ATR_RING_SIZE_RESET            4u
#define ATR_RING_CTRL_ENABLE           0x00000001u
#define ATR_RING_STATUS_ENABLED        0x00000001u
#define ATR_RING_STATUS_ERROR          0x00000002u
#define ATR_RING_STATUS_QUEUE_SHIFT    2u
#define ATR_RING_STATUS_QUEUE_MASK     0x000001FCu
#define ATR_RING_STATUS_FLAGGED        0x00000200u
#define ATR_RING_STATUS_BUSY           0x00000400u
#define ATR_COAL_COUNT_MASK            0x0000FFFFu
#define ATR_COAL_COUNT_RESET           1u
#define ATR_COAL_TIME_NS_RESET         10000u
#define ATR_RING_BATCH_MAX             16u
#define ATR_RING_QUEUE_DEPTH           64u

/* RING RECORDS (32 bytes, word w at byte 4w) */
#define ATR_REC_BYTES                  32u
#define ATR_REC_PATH_FAILED            1u
#define ATR_REC_PATH_RECOVERED         2u
#define ATR_REC_FLOW_FAILED            3u
#define ATR_REC_HOST_ERROR             4u
#define ATR_REC_TRACE                  5u
#define ATR_REC_W0_TYPE_MASK           0x000000FFu
#define ATR_REC_W0_COALESCED           0x00000100u
#define ATR_REC_W0_FLOW_SHIFT          16u
#define ATR_REC_W0_FLOW_MASK           0xFFFF0000u
#define ATR_REC_W1_GEN_MASK            0x000000FFu
#define ATR_REC_W1_PATH_SHIFT          8u
#define ATR_REC_W1_PATH_MASK           0x00000700u
#define ATR_REC_COAL_FAILED_MASK       0x000000FFu
#define ATR_REC_COAL_RECOVERED_SHIFT   8u
#define ATR_REC_COAL_RECOVERED_MASK    0x0000FF00u
#define ATR_REC_COAL_FLOW_FAILED       0x00010000u
#define ATR_REC_COAL_HOST_ERROR        0x00020000u

/* COMMAND OPCODES */
#define ATR_CMD_CREATE                 1u
#define ATR_CMD_MODIFY                 2u
#define ATR_CMD_DESTROY                3u

/* COMPLETION STATUS */
#define ATR_CPL_OK                     0u
#define ATR_CPL_EXISTS                 1u
#define ATR_CPL_NO_FLOW                2u
#define ATR_CPL_BAD_PROFILE            3u
#define ATR_CPL_BAD_ARG                4u

/* PROFILE WORDS (byte offsets inside a 64-byte profile) */
#define ATR_PROF_CONTROL               0x00u
#define ATR_PROF_AI_BETA               0x04u
#define ATR_PROF_TARGET_NS             0x08u
#define ATR_PROF_WND_INIT              0x0Cu
#define ATR_PROF_WND_FLOOR             0x10u
#define ATR_PROF_WND_CEIL              0x14u
#define ATR_PROF_INIT_RTT_NS           0x18u
#define ATR_PROF_RATE_MIN              0x1Cu
#define ATR_PROF_RATE_MAX              0x20u
#define ATR_PROF_MIN_WINDOW_NS         0x24u
#define ATR_PROF_BURST_CYCLES          0x28u
#define ATR_PROF_TOKEN_BUCKET          0x2Cu
#define ATR_PROF_RTO_NS                0x30u
#define ATR_PROF_PROBE_NS              0x34u
#define ATR_PROF_WORDS                 14u

#define ATR_PROF_MTU_LOG2_SHIFT        0u
#define ATR_PROF_MTU_LOG2_MASK         0x0000000Fu
#define ATR_PROF_QUANTUM_LOG2_SHIFT    4u
#define ATR_PROF_QUANTUM_LOG2_MASK     0x000001F0u
#define ATR_PROF_SRTT_SHIFT_SHIFT      9u
#define ATR_PROF_SRTT_SHIFT_MASK       0x00000E00u
#define ATR_PROF_CLAMP_SHIFT_SHIFT     12u
#define ATR_PROF_CLAMP_SHIFT_MASK      0x00007000u
#define ATR_PROF_ALPHA_SHIFT_SHIFT     15u
#define ATR_PROF_ALPHA_SHIFT_MASK      0x00078000u
#define ATR_PROF_VALID                 0x80000000u
#define ATR_PROF_AI_SHIFT              0u
#define ATR_PROF_AI_MASK               0x0000FFFFu
#define ATR_PROF_BETA_SHIFT            16u
#define ATR_PROF_BETA_MASK             0x00FF0000u
#define ATR_PROF_FIELD24_MASK          0x00FFFFFFu
#define ATR_PROF_TB_DEPTH_SHIFT        0u
#define ATR_PROF_TB_DEPTH_MASK         0x000000FFu
#define ATR_PROF_TB_SHIFT_SHIFT        8u
#define ATR_PROF_TB_SHIFT_MASK         0x00001F00u

/* COUNTER INDICES */
#define ATR_CNT_REJECT(cause)          ((unsigned)(cause))
#define ATR_CNT_REJECT_FLOW_RANGE      0u
#define ATR_CNT_REJECT_KIND            1u
#define ATR_CNT_REJECT_PATH            2u
#define ATR_CNT_REJECT_TS_FUTURE       3u
#define ATR_CNT_REJECT_TS_STALE        4u
#define ATR_CNT_REJECT_NO_FLOW         5u
#define ATR_CNT_REJECT_GEN             6u
#define ATR_CNT_REJECT_SEQ_WINDOW      7u
#define ATR_CNT_REJECT_DUPLICATE       8u
#define ATR_CNT_REJECT_BYTES           9u
#define ATR_CNT_REJECT_RATE            10u
#define ATR_CNT_REJECT_SPILL_FAILED    11u
#define ATR_CNT_EVENTS                 16u
#define ATR_CNT_DOORBELLS              17u
#define ATR_CNT_DOORBELL_GEN           18u
#define ATR_CNT_DOORBELL_RANGE         19u
#define ATR_CNT_DOORBELL_STALE         20u
#define ATR_CNT_GRANTS                 21u
#define ATR_CNT_PROBE_GRANTS           22u
#define ATR_CNT_REPLAYS                23u
#define ATR_CNT_RESCHED_REFUSED        24u
#define ATR_CNT_COMMANDS               25u
#define ATR_CNT_GRANT_BYTES            26u
#define ATR_CNT_EPOCHS                 27u
#define ATR_CNT_TIMEOUTS               28u
#define ATR_CNT_PATH_FAILURES          29u
#define ATR_CNT_NACK_BYTES             30u
#define ATR_CNT_PATH_RECOVERIES        31u
#define ATR_CNT_TIMER_CHECKS           32u
#define ATR_CNT_TIMEOUT_BYTES          33u
#define ATR_CNT_RING_RECORDS           34u
#define ATR_CNT_RING_OVERFLOW          35u
#define ATR_CNT_RING_FLAGGED           36u
#define ATR_CNT_RING_ERRORS            37u
#define ATR_CNT_RING_IRQS              38u
#define ATR_CNT_TRACE_DROPPED          39u

#endif
