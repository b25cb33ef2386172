#ifndef PHO_REGS_H
#define PHO_REGS_H

#include <stdint.h>

/* byte addresses of the APB4 register file; every register is 32 bits */

#define PHO_FIELD(value, name) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)
#define PHO_FIELD_GET(reg, name) (((uint32_t)(reg) & name##_MASK) >> name##_SHIFT)

/* global registers */
#define PHO_ID                                  0x0000u
#define PHO_ID_VALUE                            0x50484F54u
#define PHO_BUILD                               0x0004u
#define PHO_BUILD_NUM_LANES_SHIFT               0
#define PHO_BUILD_NUM_LANES_MASK                0x0000001Fu
#define PHO_BUILD_DICT_EN_SHIFT                 8
#define PHO_BUILD_DICT_EN_MASK                  0x00000100u
#define PHO_BUILD_CAPTURE_EN_SHIFT              9
#define PHO_BUILD_CAPTURE_EN_MASK               0x00000200u

#define PHO_CONTROL                             0x0008u
#define PHO_CONTROL_ARM                         0x00000001u
#define PHO_CONTROL_DISARM                      0x00000002u
#define PHO_CONTROL_REARM                       0x00000004u
#define PHO_CONTROL_COMMIT                      0x00000008u
#define PHO_CONTROL_CLEAR_HIT_COUNTERS          0x00000010u
#define PHO_CONTROL_CLEAR_SUPPRESSED_COUNTERS   0x00000020u

#define PHO_STATUS                              0x000Cu
#define PHO_STATUS_ARMED                        0x00000001u
#define PHO_STATUS_STOPPED                      0x00000002u
#define PHO_STATUS_COMMIT_BUSY                  0x00000004u
#define PHO_STATUS_LEVEL_SHIFT                  8
#define PHO_STATUS_LEVEL_MASK                   0x00000700u

#define PHO_IRQ_STATUS                          0x0010u
#define PHO_IRQ_ENABLE                          0x0014u
#define PHO_IRQ_TRIGGER(k)                      (0x00000001u << (k))
#define PHO_IRQ_GROUP_LOSS(g)                   (0x00000010u << (g))
#define PHO_IRQ_GROUP_ERROR(g)                  (0x00000100u << (g))
#define PHO_IRQ_SEQ_STOPPED                     0x00001000u
#define PHO_IRQ_DICT_DONE                       0x00002000u
#define PHO_IRQ_DRAIN_DONE                      0x00004000u
#define PHO_IRQ_DRAIN_ERROR                     0x00008000u
#define PHO_IRQ_PRBS_LOSS                       0x00010000u
#define PHO_IRQ_SYNC_ERROR                      0x00040000u
#define PHO_IRQ_LINK_DROP                       0x00080000u
#define PHO_IRQ_ALL                             0x000FFFFFu

#define PHO_SEQ_CONFIG                          0x0018u
#define PHO_SEQ_CONFIG_FINAL_LEVEL_SHIFT        0
#define PHO_SEQ_CONFIG_FINAL_LEVEL_MASK         0x00000007u
#define PHO_SEQ_CONFIG_CONTINUOUS               0x00000100u

/* lane registers, l below NUM_LANES */
#define PHO_LANE_BASE(l)                        (0x0100u + 0x10u * (uint32_t)(l))
#define PHO_LANE_CONFIG(l)                      (PHO_LANE_BASE(l) + 0x0u)
#define PHO_LANE_CONFIG_INVERT                  0x00000001u
#define PHO_LANE_CONFIG_MSB_FIRST               0x00000002u
#define PHO_LANE_CONFIG_DOWN_LIMIT_SHIFT        8
#define PHO_LANE_CONFIG_DOWN_LIMIT_MASK         0x0000FF00u
#define PHO_LANE_STATUS(l)                      (PHO_LANE_BASE(l) + 0x4u)
#define PHO_LANE_STATUS_SKEW_SHIFT              0
#define PHO_LANE_STATUS_SKEW_MASK               0x000003FFu
#define PHO_LANE_STATUS_SKEW_BITS               10
#define PHO_LANE_STATUS_DOWN                    0x00010000u

/* group registers, g from 0 to 3 */
#define PHO_GROUP_BASE(g)                       (0x0200u + 0x40u * (uint32_t)(g))
#define PHO_GROUP_CONFIG(g)                     (PHO_GROUP_BASE(g) + 0x00u)
#define PHO_GROUP_CONFIG_ENABLE                 0x00000001u
#define PHO_GROUP_CONFIG_AUTO_REALIGN           0x00000002u
#define PHO_GROUP_CONFIG_FIRST_LANE_SHIFT       4
#define PHO_GROUP_CONFIG_FIRST_LANE_MASK        0x000000F0u
#define PHO_GROUP_CONFIG_LANE_COUNT_SHIFT       8
#define PHO_GROUP_CONFIG_LANE_COUNT_MASK        0x00001F00u
#define PHO_GROUP_CONFIG_MARKER_LEN_SHIFT       16
#define PHO_GROUP_CONFIG_MARKER_LEN_MASK        0x007F0000u
#define PHO_MARKER_LO(g)                        (PHO_GROUP_BASE(g) + 0x04u)
#define PHO_MARKER_HI(g)                        (PHO_GROUP_BASE(g) + 0x08u)
#define PHO_MARKER_MASK_LO(g)                   (PHO_GROUP_BASE(g) + 0x0Cu)
#define PHO_MARKER_MASK_HI(g)                   (PHO_GROUP_BASE(g) + 0x10u)
#define PHO_MARKER_PERIOD(g)                    (PHO_GROUP_BASE(g) + 0x14u)
#define PHO_MARKER_PERIOD_SHIFT                 0
#define PHO_MARKER_PERIOD_MASK                  0x0000FFFFu
#define PHO_GROUP_STATUS(g)                     (PHO_GROUP_BASE(g) + 0x18u)
#define PHO_GROUP_STATUS_STATE_SHIFT            0
#define PHO_GROUP_STATUS_STATE_MASK             0x00000003u
#define PHO_GROUP_STATUS_BYTE_PHASE_SHIFT       8
#define PHO_GROUP_STATUS_BYTE_PHASE_MASK        0x00001F00u
#define PHO_GROUP_STATUS_REF_LANE_SHIFT         16
#define PHO_GROUP_STATUS_REF_LANE_MASK          0x000F0000u
#define PHO_GROUP_STATE_DISABLED                0u
#define PHO_GROUP_STATE_SEARCH                  1u
#define PHO_GROUP_STATE_SETTLE                  2u
#define PHO_GROUP_STATE_LOCKED                  3u
#define PHO_GROUP_EVENTS(g)                     (PHO_GROUP_BASE(g) + 0x1Cu)
#define PHO_GROUP_EVENTS_LOSS                   0x00000001u
#define PHO_GROUP_EVENTS_ALIGN_ERROR            0x00000002u
#define PHO_GROUP_EVENTS_PERIOD_REFUSED         0x00000004u
#define PHO_GROUP_EVENTS_OVERLAP_REFUSED        0x00000008u
#define PHO_GROUP_REALIGN(g)                    (PHO_GROUP_BASE(g) + 0x20u)
#define PHO_GROUP_REALIGN_REALIGN               0x00000001u
#define PHO_SUPPRESSED_COUNT(g)                 (PHO_GROUP_BASE(g) + 0x24u)

/* lane matcher registers, m = 4 * lane + k below 4 * NUM_LANES */
#define PHO_MATCH_BASE(m)                       (0x1000u + 0x20u * (uint32_t)(m))
#define PHO_PATTERN_LO(m)                       (PHO_MATCH_BASE(m) + 0x00u)
#define PHO_PATTERN_HI(m)                       (PHO_MATCH_BASE(m) + 0x04u)
#define PHO_MASK_LO(m)                          (PHO_MATCH_BASE(m) + 0x08u)
#define PHO_MASK_HI(m)                          (PHO_MATCH_BASE(m) + 0x0Cu)
#define PHO_MATCH_CONFIG(m)                     (PHO_MATCH_BASE(m) + 0x10u)
#define PHO_MATCH_CONFIG_LENGTH_SHIFT           0
#define PHO_MATCH_CONFIG_LENGTH_MASK            0x0000007Fu
#define PHO_MATCH_CONFIG_NOT_EQUAL              0x00000100u
#define PHO_MATCH_CONFIG_CHAIN                  0x00001000u
#define PHO_HIT_COUNT(m)                        (PHO_MATCH_BASE(m) + 0x14u)

/* sequencer level registers, L from 0 to 7, s from 0 to 3 */
#define PHO_LEVEL_BASE(L)                       (0x2000u + 0x40u * (uint32_t)(L))
#define PHO_SELECT(L, s)                        (PHO_LEVEL_BASE(L) + 0x04u * (uint32_t)(s))
#define PHO_SELECT_KIND_LOW_SHIFT               0
#define PHO_SELECT_KIND_LOW_MASK                0x00000003u
#define PHO_SELECT_KIND_HIGH_SHIFT              30
#define PHO_SELECT_KIND_HIGH_MASK               0x40000000u
#define PHO_SELECT_INDEX_SHIFT                  2
#define PHO_SELECT_INDEX_MASK                   0x000000FCu
#define PHO_SELECT_DICT_ID_SHIFT                8
#define PHO_SELECT_DICT_ID_MASK                 0x0007FF00u
#define PHO_SELECT_DICT_ID_MASK_SHIFT           19
#define PHO_SELECT_DICT_ID_MASK_MASK            0x3FF80000u
#define PHO_SELECT_KIND_LANE_MATCH              0u
#define PHO_SELECT_KIND_GROUP_MATCH             1u
#define PHO_SELECT_KIND_DICT                    2u
#define PHO_SELECT_KIND_XTRIG                   3u
#define PHO_SELECT_KIND_PRBS                    4u
/* kind is bits 1:0 with its third bit in bit 30 */
#define PHO_SELECT_KIND(kind) \
    (PHO_FIELD((kind), PHO_SELECT_KIND_LOW) | PHO_FIELD((uint32_t)(kind) >> 2, PHO_SELECT_KIND_HIGH))
#define PHO_SELECT_KIND_GET(reg) \
    (PHO_FIELD_GET((reg), PHO_SELECT_KIND_LOW) | (PHO_FIELD_GET((reg), PHO_SELECT_KIND_HIGH) << 2))
#define PHO_TRUTH_TABLE(L)                      (PHO_LEVEL_BASE(L) + 0x10u)
#define PHO_TRUTH_TABLE_SHIFT                   0
#define PHO_TRUTH_TABLE_MASK                    0x0000FFFFu
#define PHO_COUNT(L)                            (PHO_LEVEL_BASE(L) + 0x14u)
#define PHO_MIN_DISTANCE(L)                     (PHO_LEVEL_BASE(L) + 0x18u)
#define PHO_MAX_DISTANCE(L)                     (PHO_LEVEL_BASE(L) + 0x1Cu)
#define PHO_TIMEOUT(L)                          (PHO_LEVEL_BASE(L) + 0x20u)
#define PHO_LEVEL_CONFIG(L)                     (PHO_LEVEL_BASE(L) + 0x24u)
#define PHO_LEVEL_CONFIG_RESTART_LEVEL_SHIFT    0
#define PHO_LEVEL_CONFIG_RESTART_LEVEL_MASK     0x00000007u
#define PHO_LEVEL_CONFIG_DISTANCE_GROUP_SHIFT   8
#define PHO_LEVEL_CONFIG_DISTANCE_GROUP_MASK    0x00000300u

/* trigger outputs k and cross-trigger inputs i, from 0 to 3 */
#define PHO_TRIG_OUT_CONFIG(k)                  (0x3000u + 0x4u * (uint32_t)(k))
#define PHO_TRIG_OUT_CONFIG_ENABLE              0x00000001u
#define PHO_TRIG_OUT_CONFIG_LEVEL_SHIFT         8
#define PHO_TRIG_OUT_CONFIG_LEVEL_MASK          0x00000700u
#define PHO_XTRIG_CONFIG(i)                     (0x3010u + 0x4u * (uint32_t)(i))
#define PHO_XTRIG_CONFIG_ENABLE                 0x00000001u
#define PHO_XTRIG_CONFIG_INVERT                 0x00000002u
#define PHO_XTRIG_CONFIG_EDGE_DETECT            0x00000004u
#define PHO_XTRIG_CONFIG_SOURCE_LINK            0x00000008u
#define PHO_XTRIG_CONFIG_LINK_MASK_SHIFT        4
#define PHO_XTRIG_CONFIG_LINK_MASK_MASK         0x000000F0u

/* group matchers m, from 0 to 7 */
#define PHO_GROUP_MATCH_BASE(m)                 (0x4000u + 0x20u * (uint32_t)(m))
#define PHO_GROUP_PATTERN_LO(m)                 (PHO_GROUP_MATCH_BASE(m) + 0x00u)
#define PHO_GROUP_PATTERN_HI(m)                 (PHO_GROUP_MATCH_BASE(m) + 0x04u)
#define PHO_GROUP_MASK_LO(m)                    (PHO_GROUP_MATCH_BASE(m) + 0x08u)
#define PHO_GROUP_MASK_HI(m)                    (PHO_GROUP_MATCH_BASE(m) + 0x0Cu)
#define PHO_GROUP_MATCH_CONFIG(m)               (PHO_GROUP_MATCH_BASE(m) + 0x10u)
#define PHO_GROUP_MATCH_CONFIG_LENGTH_SHIFT     0
#define PHO_GROUP_MATCH_CONFIG_LENGTH_MASK      0x0000007Fu
#define PHO_GROUP_MATCH_CONFIG_NOT_EQUAL        0x00000100u
#define PHO_GROUP_MATCH_CONFIG_CHAIN            0x00001000u
#define PHO_GROUP_MATCH_CONFIG_GROUP_SHIFT      16
#define PHO_GROUP_MATCH_CONFIG_GROUP_MASK       0x00030000u
#define PHO_GROUP_HIT_COUNT(m)                  (PHO_GROUP_MATCH_BASE(m) + 0x14u)

/* dictionary, with DICT_EN = 1; k from 0 to 3 */
#define PHO_DICT_COMMAND                        0x5000u
#define PHO_DICT_COMMAND_OP_SHIFT               0
#define PHO_DICT_COMMAND_OP_MASK                0x00000003u
#define PHO_DICT_OP_INSERT                      1u
#define PHO_DICT_OP_DELETE                      2u
#define PHO_DICT_OP_CLEAR                       3u
#define PHO_DICT_TABLE                          0x5004u
#define PHO_DICT_TABLE_SHIFT                    0
#define PHO_DICT_TABLE_MASK                     0x00000003u
#define PHO_DICT_PATTERN_LO                     0x5008u
#define PHO_DICT_PATTERN_HI                     0x500Cu
#define PHO_DICT_ID                             0x5010u
#define PHO_DICT_ID_SHIFT                       0
#define PHO_DICT_ID_MASK                        0x000007FFu
#define PHO_DICT_STATUS                         0x5014u
#define PHO_DICT_STATUS_BUSY                    0x00000001u
#define PHO_DICT_STATUS_RESULT_SHIFT            8
#define PHO_DICT_STATUS_RESULT_MASK             0x00000300u
#define PHO_DICT_STATUS_MOVES_SHIFT             16
#define PHO_DICT_STATUS_MOVES_MASK              0x007F0000u
#define PHO_DICT_RESULT_DONE                    0u
#define PHO_DICT_RESULT_PRESENT                 1u
#define PHO_DICT_RESULT_FAILED                  2u
#define PHO_DICT_RESULT_NOT_FOUND               3u
#define PHO_DICT_SEARCH                         0x5018u
#define PHO_DICT_SEARCH_GROUP_SHIFT             0
#define PHO_DICT_SEARCH_GROUP_MASK              0x00000003u
#define PHO_DICT_POSITION                       0x501Cu
#define PHO_DICT_POSITION_SHIFT(k)              (8u * (uint32_t)(k))
#define PHO_DICT_POSITION_MASK(k)               (0x0000003Fu << PHO_DICT_POSITION_SHIFT(k))
#define PHO_DICT_POSITION_RESET                 0x03020100u
#define PHO_DICT_HIT_COUNT(k)                   (0x5020u + 0x4u * (uint32_t)(k))

/* capture and DMA, with CAPTURE_EN = 1 */
#define PHO_CAPTURE_CONFIG                      0x6000u
#define PHO_CAPTURE_CONFIG_ENABLE               0x00000001u
#define PHO_PRETRIGGER_DEPTH                    0x6004u
#define PHO_PRETRIGGER_DEPTH_MAX                2032u
#define PHO_DMA_BASE_LO                         0x6008u
#define PHO_DMA_BASE_ALIGN                      0x00000100u
#define PHO_DMA_BASE_HI                         0x600Cu
#define PHO_CAPTURE_STATUS                      0x6010u
#define PHO_CAPTURE_STATUS_STATE_SHIFT          0
#define PHO_CAPTURE_STATUS_STATE_MASK           0x00000003u
#define PHO_CAPTURE_STATUS_SKIPPED              0x00000004u
#define PHO_CAPTURE_STATUS_COUNT_SHIFT          16
#define PHO_CAPTURE_STATUS_COUNT_MASK           0x0FFF0000u
#define PHO_CAPTURE_STATE_IDLE                  0u
#define PHO_CAPTURE_STATE_RUNNING               1u
#define PHO_CAPTURE_STATE_DRAINING              2u
#define PHO_CAPTURE_STATE_DONE                  3u
#define PHO_DMA_ERROR_COUNT                     0x6014u

/* PRBS checkers, l below NUM_LANES */
#define PHO_PRBS_BASE(l)                        (0x7000u + 0x40u * (uint32_t)(l))
#define PHO_PRBS_CONFIG(l)                      (PHO_PRBS_BASE(l) + 0x00u)
#define PHO_PRBS_CONFIG_ENABLE                  0x00000001u
#define PHO_PRBS_CONFIG_INVERT                  0x00000002u
#define PHO_PRBS_CONFIG_POLYNOMIAL_SHIFT        4
#define PHO_PRBS_CONFIG_POLYNOMIAL_MASK         0x00000070u
#define PHO_PRBS_CONFIG_LOCK_COUNT_SHIFT        8
#define PHO_PRBS_CONFIG_LOCK_COUNT_MASK         0x0000FF00u
#define PHO_PRBS_CONFIG_LOSS_THRESHOLD_SHIFT    16
#define PHO_PRBS_CONFIG_LOSS_THRESHOLD_MASK     0x003F0000u
#define PHO_PRBS_POLYNOMIAL_PRBS7               0u
#define PHO_PRBS_POLYNOMIAL_PRBS9               1u
#define PHO_PRBS_POLYNOMIAL_PRBS11              2u
#define PHO_PRBS_POLYNOMIAL_PRBS15              3u
#define PHO_PRBS_POLYNOMIAL_PRBS23              4u
#define PHO_PRBS_POLYNOMIAL_PRBS31              5u
#define PHO_PRBS_COMMAND(l)                     (PHO_PRBS_BASE(l) + 0x04u)
#define PHO_PRBS_COMMAND_SNAPSHOT               0x00000001u
#define PHO_PRBS_COMMAND_CLEAR                  0x00000002u
#define PHO_PRBS_STATUS(l)                      (PHO_PRBS_BASE(l) + 0x08u)
#define PHO_PRBS_STATUS_STATE_SHIFT             0
#define PHO_PRBS_STATUS_STATE_MASK              0x00000003u
#define PHO_PRBS_STATE_OFF                      0u
#define PHO_PRBS_STATE_SYNC                     1u
#define PHO_PRBS_STATE_LOCKED                   2u
#define PHO_PRBS_EVENTS(l)                      (PHO_PRBS_BASE(l) + 0x0Cu)
#define PHO_PRBS_EVENTS_LOSS                    0x00000001u
#define PHO_PRBS_BITS_LO(l)                     (PHO_PRBS_BASE(l) + 0x10u)
#define PHO_PRBS_BITS_HI(l)                     (PHO_PRBS_BASE(l) + 0x14u)
#define PHO_PRBS_ERRORS_LO(l)                   (PHO_PRBS_BASE(l) + 0x18u)
#define PHO_PRBS_ERRORS_HI(l)                   (PHO_PRBS_BASE(l) + 0x1Cu)
#define PHO_PRBS_ERRORS_HI_SHIFT                0
#define PHO_PRBS_ERRORS_HI_MASK                 0x0000FFFFu
#define PHO_PRBS_LOSS_COUNT(l)                  (PHO_PRBS_BASE(l) + 0x20u)
#define PHO_PRBS_LOSS_COUNT_SHIFT               0
#define PHO_PRBS_LOSS_COUNT_MASK                0x0000FFFFu

/* cross-trigger link, receive links i from 0 to 3 */
#define PHO_LINK_BASE                           0x8000u
#define PHO_LINK_SYNC                           (PHO_LINK_BASE + 0x00u)
#define PHO_LINK_SYNC_ENABLE                    0x00000001u
#define PHO_LINK_SYNC_CONTINUOUS                0x00000002u
#define PHO_LINK_SYNC_LOAD_SHIFT                8
#define PHO_LINK_SYNC_LOAD_MASK                 0x0000FF00u
#define PHO_LINK_LATENCY                        (PHO_LINK_BASE + 0x04u)
#define PHO_LINK_LATENCY_SHIFT                  0
#define PHO_LINK_LATENCY_MASK                   0x0000003Fu
#define PHO_LINK_LATENCY_MIN                    2u
#define PHO_LINK_LATENCY_MAX                    63u
#define PHO_LINK_RX_ENABLE                      (PHO_LINK_BASE + 0x08u)
#define PHO_LINK_RX_ENABLE_LINK(i)              (0x00000001u << (i))
#define PHO_LINK_STATUS                         (PHO_LINK_BASE + 0x0Cu)
#define PHO_LINK_STATUS_SYNCED                  0x00000001u
#define PHO_LINK_STATUS_LINK_TIME_SHIFT         8
#define PHO_LINK_STATUS_LINK_TIME_MASK          0x0000FF00u
#define PHO_LINK_STATUS_PULSE_TIME_SHIFT        16
#define PHO_LINK_STATUS_PULSE_TIME_MASK         0x00FF0000u
#define PHO_LINK_EVENTS                         (PHO_LINK_BASE + 0x10u)
#define PHO_LINK_EVENTS_SYNC_ERROR              0x00000001u
#define PHO_LINK_EVENTS_DROP(i)                 (0x00000010u << (i))
#define PHO_LINK_COMMAND                        (PHO_LINK_BASE + 0x14u)
#define PHO_LINK_COMMAND_CLEAR_AGES(i)          (0x00000001u << (i))
#define PHO_LINK_COMMAND_CLEAR_DROPS(i)         (0x00000100u << (i))
#define PHO_LINK_DROP_COUNT(i)                  (PHO_LINK_BASE + 0x20u + 0x4u * (uint32_t)(i))
#define PHO_LINK_DROP_COUNT_SHIFT               0
#define PHO_LINK_DROP_COUNT_MASK                0x0000FFFFu
#define PHO_LINK_AGES(i)                        (PHO_LINK_BASE + 0x30u + 0x4u * (uint32_t)(i))
#define PHO_LINK_AGES_MIN_AGE_SHIFT             0
#define PHO_LINK_AGES_MIN_AGE_MASK              0x000000FFu
#define PHO_LINK_AGES_MAX_AGE_SHIFT             8
#define PHO_LINK_AGES_MAX_AGE_MASK              0x0000FF00u
#define PHO_LINK_AGES_AGE_SEEN                  0x00010000u

#endif
