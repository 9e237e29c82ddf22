/* Forsythia-TF registers */

#ifndef FSY_REGS_H
#define FSY_REGS_H

#include <stdint.h>

/* Build sizes: define FSY_SMALL for the small build */
#ifdef FSY_SMALL
#define FSY_WIRES 128u
#define FSY_SLOPES 8u
#else
#define FSY_WIRES 256u
#define FSY_SLOPES 16u
#endif
#define FSY_LANES 6u
#define FSY_SUPERLAYERS 6u
#define FSY_LAYERS 6u
#define FSY_REGIONS 3u
#define FSY_HIT_BEATS (FSY_LAYERS * FSY_WIRES / 64u)
#define FSY_POSITIONS (FSY_WIRES / 2u)
#define FSY_SLOPE_BINS (FSY_SLOPES / 2u)
#define FSY_ROAD_ENTRIES 8u
#define FSY_ROADS_PER_BANK (FSY_POSITIONS * FSY_SLOPE_BINS * FSY_ROAD_ENTRIES)
#define FSY_CLASSES 1024u
#define FSY_COEF_WORDS 11u
#define FSY_SEG_CAP 8u
#define FSY_POLAR_BINS 32u
#define FSY_POLAR_WORDS (FSY_POLAR_BINS * FSY_POLAR_BINS)
#define FSY_POLAR_BIN_WORDS 2u
#define FSY_CLUSTERS 16u
#define FSY_PREDICT_ENTRIES 32u

/* Register offsets */
#define FSY_ID 0x000u
#define FSY_BUILD 0x004u
#define FSY_SIZES 0x008u
#define FSY_CTRL 0x00Cu
#define FSY_STATUS 0x010u
#define FSY_SL_MIN 0x014u
#define FSY_REGION_MIN 0x018u
#define FSY_DEAD_CREDIT 0x01Cu
#define FSY_FILTER 0x020u
#define FSY_SLOPE_TOL 0x024u
#define FSY_LANE_TIMEOUT 0x028u
#define FSY_SCRUB_CTRL 0x02Cu
#define FSY_IRQ_STATUS 0x030u
#define FSY_IRQ_ENABLE 0x034u
#define FSY_SPY_TRIGGER 0x038u
#define FSY_SPY_FRAME 0x03Cu
#define FSY_LOG_STATUS 0x040u
#define FSY_LOG_HEAD0 0x044u
#define FSY_LOG_HEAD1 0x048u
#define FSY_LOG_POP 0x04Cu
#define FSY_DRIFT_CTRL 0x050u
#define FSY_SHARE_CTRL 0x054u
#define FSY_WINDOW_CTRL 0x058u
#define FSY_POLAR_CTRL 0x05Cu
#define FSY_CALO_CTRL 0x060u

/* Register values */
#define FSY_ID_VALUE 0x46535954u
#define FSY_BUILD_WIRES_SHIFT 0u
#define FSY_BUILD_WIRES_MASK 0x0000FFFFu
#define FSY_BUILD_SLOPES_SHIFT 16u
#define FSY_BUILD_SLOPES_MASK 0x00FF0000u
#define FSY_BUILD_MINOR_SHIFT 24u
#define FSY_BUILD_MINOR_MASK 0x0F000000u
#define FSY_BUILD_MAJOR_SHIFT 28u
#define FSY_BUILD_MAJOR_MASK 0xF0000000u
#define FSY_VERSION_MAJOR 1u
#define FSY_VERSION_MINOR 5u
#define FSY_SIZES_ROADS_SHIFT 0u
#define FSY_SIZES_ROADS_MASK 0x0000FFFFu
#define FSY_SIZES_CLASSES_SHIFT 16u
#define FSY_SIZES_CLASSES_MASK 0xFFFF0000u

/* CTRL */
#define FSY_CTRL_TRACK_EN (1u << 0)
#define FSY_CTRL_TABLE_SWAP (1u << 8)
#define FSY_CTRL_MASK_SWAP (1u << 9)
#define FSY_CTRL_COUNTER_CLEAR (1u << 10)
#define FSY_CTRL_SPY_ARM (1u << 11)
#define FSY_CTRL_SPY_REQUEST (1u << 12)

/* STATUS */
#define FSY_STATUS_INIT_DONE (1u << 0)
#define FSY_STATUS_TABLE_SWAP_PENDING (1u << 1)
#define FSY_STATUS_MASK_SWAP_PENDING (1u << 2)
#define FSY_STATUS_TABLE_BANK (1u << 3)
#define FSY_STATUS_MASK_BANK (1u << 4)
#define FSY_STATUS_SPY_ARMED (1u << 5)
#define FSY_STATUS_SPY_FROZEN (1u << 6)
#define FSY_STATUS_LANES_LOCKED_SHIFT 8u
#define FSY_STATUS_LANES_LOCKED_MASK 0x00003F00u
#define FSY_STATUS_CALO_LOCKED (1u << 14)
#define FSY_STATUS_FIFO_FRAMES_SHIFT 16u
#define FSY_STATUS_FIFO_FRAMES_MASK 0x007F0000u

/* DRIFT_CTRL: time beats are taken at each header, refinement at each close */
#define FSY_DRIFT_CTRL_TIME_EN (1u << 0)
#define FSY_DRIFT_CTRL_REFINE_EN (1u << 1)
#define FSY_DRIFT_CTRL_RESET 0u

/* SHARE_CTRL: taken by each frame at its close */
#define FSY_SHARE_CTRL_SEND_EN (1u << 0)
#define FSY_SHARE_CTRL_RECV_LOWER_EN (1u << 1)
#define FSY_SHARE_CTRL_RECV_UPPER_EN (1u << 2)
#define FSY_SHARE_CTRL_RESET 0u

/* WINDOW_CTRL: taken by each frame at its close, tolerances 0 to 3 */
#define FSY_WINDOW_CTRL_TWO_FRAME_EN (1u << 0)
#define FSY_WINDOW_CTRL_POS_TOL_SHIFT 4u
#define FSY_WINDOW_CTRL_POS_TOL_MASK 0x00000030u
#define FSY_WINDOW_CTRL_PHI_TOL_SHIFT 8u
#define FSY_WINDOW_CTRL_PHI_TOL_MASK 0x00000300u
#define FSY_WINDOW_CTRL_RESET 0u

/* POLAR_CTRL: taken by each frame at its close */
#define FSY_POLAR_CTRL_EN (1u << 0)
#define FSY_POLAR_CTRL_RESET 0u

/* CALO_CTRL: taken by each frame at its close, momentum shift 0 to 15 */
#define FSY_CALO_CTRL_EN (1u << 0)
#define FSY_CALO_CTRL_MOM_SHIFT_SHIFT 4u
#define FSY_CALO_CTRL_MOM_SHIFT_MASK 0x000000F0u
#define FSY_CALO_CTRL_E_MIN_SHIFT 16u
#define FSY_CALO_CTRL_E_MIN_MASK 0xFFFF0000u
#define FSY_CALO_CTRL_RESET 0u

/* SL_MIN: superlayer s in bits 3s+2 to 3s, 4 to 6 */
#define FSY_SL_MIN_SHIFT(s) (3u * (s))
#define FSY_SL_MIN_MASK(s) (0x7u << FSY_SL_MIN_SHIFT(s))
#define FSY_SL_MIN_LOW 4u
#define FSY_SL_MIN_HIGH 6u
#define FSY_SL_MIN_RESET 0x00024924u

/* REGION_MIN: region r in bits 4r+3 to 4r, 8 to 12 */
#define FSY_REGION_MIN_SHIFT(r) (4u * (r))
#define FSY_REGION_MIN_MASK(r) (0xFu << FSY_REGION_MIN_SHIFT(r))
#define FSY_REGION_MIN_LOW 8u
#define FSY_REGION_MIN_HIGH 12u
#define FSY_REGION_MIN_RESET 0x00000888u

/* DEAD_CREDIT: 0 to 6 */
#define FSY_DEAD_CREDIT_MASK 0x00000007u
#define FSY_DEAD_CREDIT_HIGH 6u
#define FSY_DEAD_CREDIT_RESET 2u

/* FILTER: bleed width 1 to 3, filter minimum 0 to 6 */
#define FSY_FILTER_BLEED_SHIFT 0u
#define FSY_FILTER_BLEED_MASK 0x00000003u
#define FSY_FILTER_BLEED_LOW 1u
#define FSY_FILTER_BLEED_HIGH 3u
#define FSY_FILTER_MIN_SHIFT 4u
#define FSY_FILTER_MIN_MASK 0x00000070u
#define FSY_FILTER_MIN_HIGH 6u
#define FSY_FILTER_RESET 0x00000022u

/* SLOPE_TOL: 0 to 15 */
#define FSY_SLOPE_TOL_MASK 0x0000000Fu
#define FSY_SLOPE_TOL_RESET 7u

/* LANE_TIMEOUT: 8 to 40 cycles */
#define FSY_LANE_TIMEOUT_MASK 0x0000003Fu
#define FSY_LANE_TIMEOUT_LOW 8u
#define FSY_LANE_TIMEOUT_HIGH 40u
#define FSY_LANE_TIMEOUT_RESET 32u

/* SCRUB_CTRL: one scrub read per interval x 16 cycles, interval 1 to 255 */
#define FSY_SCRUB_CTRL_ENABLE (1u << 0)
#define FSY_SCRUB_CTRL_INTERVAL_SHIFT 4u
#define FSY_SCRUB_CTRL_INTERVAL_MASK 0x00000FF0u
#define FSY_SCRUB_CTRL_RESET 0x00000101u

/* Interrupt causes in IRQ_STATUS and IRQ_ENABLE */
#define FSY_IRQ_LANE_ERROR (1u << 0)
#define FSY_IRQ_INPUT_GAP (1u << 1)
#define FSY_IRQ_FIFO_DROP (1u << 2)
#define FSY_IRQ_OVERFLOW (1u << 3)
#define FSY_IRQ_ECC_CORRECTED (1u << 4)
#define FSY_IRQ_ECC_UNCORRECTABLE (1u << 5)
#define FSY_IRQ_LOG_LOST (1u << 6)
#define FSY_IRQ_SPY_FROZEN (1u << 7)
#define FSY_IRQ_LATE_FRAME (1u << 8)
#define FSY_IRQ_SEQUENCE (1u << 9)
#define FSY_IRQ_CADENCE (1u << 10)
#define FSY_IRQ_HALO (1u << 11)
#define FSY_IRQ_CALO (1u << 12)
#define FSY_IRQ_ALL 0x00001FFFu

/* Frame summary bits in SPY_TRIGGER and in frame log entries */
#define FSY_SUMMARY_LANE_ERROR (1u << 0)
#define FSY_SUMMARY_INPUT_GAP (1u << 1)
#define FSY_SUMMARY_RESTART (1u << 2)
#define FSY_SUMMARY_LANE_SEQ (1u << 3)
#define FSY_SUMMARY_REGION_OVERFLOW (1u << 4)
#define FSY_SUMMARY_TRACK_OVERFLOW (1u << 5)
#define FSY_SUMMARY_ROAD_SEC (1u << 6)
#define FSY_SUMMARY_ROAD_DED (1u << 7)
#define FSY_SUMMARY_COEF_SEC (1u << 8)
#define FSY_SUMMARY_COEF_DED (1u << 9)
#define FSY_SUMMARY_LATE (1u << 10)
#define FSY_SUMMARY_HALO_LOWER_SHIFT 11u
#define FSY_SUMMARY_HALO_LOWER_MASK 0x00001800u
#define FSY_SUMMARY_HALO_UPPER_SHIFT 13u
#define FSY_SUMMARY_HALO_UPPER_MASK 0x00006000u
#define FSY_SUMMARY_POLAR_SEC (1u << 15)
#define FSY_SUMMARY_POLAR_DED (1u << 16)
#define FSY_SUMMARY_CALO_SHIFT 17u
#define FSY_SUMMARY_CALO_MASK 0x00060000u
#define FSY_SUMMARY_ALL 0x0007FFFFu

/* Halo causes in the summary and the spy halo rows */
#define FSY_HALO_NONE 0u
#define FSY_HALO_MISSING 1u
#define FSY_HALO_BAD 2u
#define FSY_HALO_DEGRADED 3u

/* Causes of absent clusters in the summary and the trailer */
#define FSY_CALO_NONE 0u
#define FSY_CALO_MISSING 1u
#define FSY_CALO_BAD 2u

/* Error log */
#define FSY_LOG_ENTRIES 32u
#define FSY_LOG_STATUS_COUNT_MASK 0x0000003Fu
#define FSY_LOG_STATUS_LOST_SHIFT 16u
#define FSY_LOG_STATUS_LOST_MASK 0xFFFF0000u
#define FSY_LOG_HEAD1_VALID (1u << 31)
#define FSY_LOG_HEAD1_KIND_SHIFT 28u
#define FSY_LOG_HEAD1_KIND_MASK 0x70000000u
#define FSY_LOG_HEAD1_SUMMARY_MASK 0x0007FFFFu
#define FSY_LOG_KIND_FRAME 0u
#define FSY_LOG_KIND_SCRUB_ROAD 1u
#define FSY_LOG_KIND_SCRUB_COEF 2u
#define FSY_LOG_KIND_FIFO 3u
#define FSY_LOG_KIND_SPY 4u
#define FSY_LOG_KIND_SCRUB_POLAR 5u
#define FSY_LOG_SCRUB_SINGLE (1u << 0)
#define FSY_LOG_SCRUB_DOUBLE (1u << 1)
#define FSY_LOG_SCRUB_RAM_SHIFT 16u
#define FSY_LOG_SCRUB_RAM_MASK 0x000F0000u
#define FSY_LOG_SCRUB_ROW_MASK 0x00000FFFu

/* Lane counters: lane l, counter k */
#define FSY_LANE_COUNTER(l, k) (0x100u + 0x20u * (l) + 4u * (k))
#define FSY_LANE_CRC 0u
#define FSY_LANE_TIMEOUTS 1u
#define FSY_LANE_SEQUENCE 2u
#define FSY_LANE_CADENCE 3u
#define FSY_LANE_OVERRUN 4u
#define FSY_LANE_LATE 5u
#define FSY_LANE_SKEWED 6u
#define FSY_LANE_MISALIGNED 7u
#define FSY_LANE_COUNTERS 8u

/* Cluster lane counters: CRC to CADENCE as a hit lane's, the rest read zero */
#define FSY_CALO_LANE 6u
#define FSY_CALO_LANE_COUNTERS 4u

/* Sector counters: counter k */
#define FSY_SECTOR_COUNTER(k) (0x200u + 4u * (k))
#define FSY_CNT_FRAMES_RELEASED 0u
#define FSY_CNT_FRAMES_DISCARDED 1u
#define FSY_CNT_INPUT_GAPS 2u
#define FSY_CNT_RESTARTS 3u
#define FSY_CNT_FIFO_DROPPED 4u
#define FSY_CNT_GAP_MERGES 5u
#define FSY_CNT_REGION_OVERFLOWS 6u
#define FSY_CNT_TRACK_OVERFLOWS 7u
#define FSY_CNT_ROAD_SEC 8u
#define FSY_CNT_ROAD_DED 9u
#define FSY_CNT_COEF_SEC 10u
#define FSY_CNT_COEF_DED 11u
#define FSY_CNT_FIFO_SEC 12u
#define FSY_CNT_FIFO_DED 13u
#define FSY_CNT_SPY_SEC 14u
#define FSY_CNT_SPY_DED 15u
#define FSY_CNT_SCRUB_SEC 16u
#define FSY_CNT_SCRUB_DED 17u
#define FSY_CNT_LATE_FRAMES 18u
#define FSY_CNT_FRAMES_SENT 19u
#define FSY_CNT_TRACKS_SENT 20u
#define FSY_CNT_UNION_FRAMES 21u
#define FSY_CNT_UNION_MISSES 22u
#define FSY_CNT_REPEATS 23u
#define FSY_CNT_POLAR_SEC 24u
#define FSY_CNT_POLAR_DED 25u
#define FSY_CNT_CALO_ABSENT 26u
#define FSY_CNT_CALO_LATE 27u
#define FSY_CNT_CALO_REPLACED 28u
#define FSY_CNT_TRACKS_MATCHED 29u
#define FSY_SECTOR_COUNTERS 30u

/* Share counters: receive port e (0 lower, 1 upper), counter k */
#define FSY_EDGE_LOWER 0u
#define FSY_EDGE_UPPER 1u
#define FSY_SHARE_COUNTER(e, k) (0x300u + 0x20u * (e) + 4u * (k))
#define FSY_SHARE_GOOD 0u
#define FSY_SHARE_BAD 1u
#define FSY_SHARE_LATE 2u
#define FSY_SHARE_MISSING 3u
#define FSY_SHARE_REPLACED 4u
#define FSY_SHARE_COUNTERS 5u

/* Table windows: write the shadow bank, never the active one */
#define FSY_SHIFT_WORD(bank, k) (0x01000u + 0x100u * (bank) + 4u * (k))
#define FSY_SHIFT_OFFSET_SHIFT(l) (3u * (l))
#define FSY_SHIFT_OFFSET_MASK(l) (0x7u << FSY_SHIFT_OFFSET_SHIFT(l))
#define FSY_NOMINAL_WORD(bank, k) (0x01040u + 0x100u * (bank) + 4u * (k))
#define FSY_NOMINAL_SHIFT(l) (5u * (l))
#define FSY_NOMINAL_MASK(l) (0x1Fu << FSY_NOMINAL_SHIFT(l))
#define FSY_DISTANCE_WORDS 2u
#define FSY_DISTANCE_WORD(bank, j) (0x01080u + 0x100u * (bank) + 4u * (j))
#define FSY_DISTANCE_SHIFT(i) (4u * (i))
#define FSY_DISTANCE_MASK(i) (0xFu << FSY_DISTANCE_SHIFT(i))
#define FSY_MASK_DEAD 0u
#define FSY_MASK_HOT 1u
#define FSY_MASK_WORD(bank, type, s, l, j) \
  (0x04000u + 0x4000u * (bank) + 0x2000u * (type) + 4u * (48u * (s) + 8u * (l) + (j)))
#define FSY_ROAD_WORD(bank, position, bin, entry) \
  (0x20000u + 0x8000u * (bank) + 4u * (64u * (position) + 8u * (bin) + (entry)))
#define FSY_ROAD_MODE_WORD(bank) (0x30000u + 4u * (bank))
#define FSY_COEF_WORD(bank, class_id, j) (0x40000u + 0x10000u * (bank) + 0x40u * (class_id) + 4u * (j))
#define FSY_POLAR_WORD(bank, polar_bin, azimuth_bin) \
  (0x60000u + 0x1000u * (bank) + 4u * (32u * (polar_bin) + (azimuth_bin)))
#define FSY_POLAR_BIN_WORD(bank, j) (0x62000u + 0x10u * (bank) + 4u * (j))
#define FSY_PREDICT_WORD(bank, entry, j) (0x63000u + 0x100u * (bank) + 8u * (entry) + 4u * (j))

/* Road entry */
#define FSY_ROAD_VALID (1u << 0)
#define FSY_ROAD_MIDDLE_LOW_SHIFT 1u
#define FSY_ROAD_MIDDLE_LOW_MASK 0x000000FEu
#define FSY_ROAD_MIDDLE_LEN_SHIFT 8u
#define FSY_ROAD_MIDDLE_LEN_MASK 0x00000700u
#define FSY_ROAD_OUTER_LOW_SHIFT 11u
#define FSY_ROAD_OUTER_LOW_MASK 0x0003F800u
#define FSY_ROAD_OUTER_LEN_SHIFT 18u
#define FSY_ROAD_OUTER_LEN_MASK 0x001C0000u
#define FSY_ROAD_CLASS_SHIFT 21u
#define FSY_ROAD_CLASS_MASK 0x7FE00000u

/* Road window mode word, written and swapped with the roads */
#define FSY_ROAD_MODE_RELATIVE (1u << 0)
#define FSY_ROAD_MODE_RESET 0u

/* Coefficient word j: coefficient 2j in bits 15:0, 2j+1 in bits 31:16 */
#define FSY_COEF_LOW_MASK 0x0000FFFFu
#define FSY_COEF_HIGH_SHIFT 16u

/* Refinement table word: V in bits 15:0, S in bits 31:16, both signed */
#define FSY_POLAR_V_MASK 0x0000FFFFu
#define FSY_POLAR_S_SHIFT 16u
#define FSY_POLAR_S_MASK 0xFFFF0000u

/* Refinement bin words of a bank, written and swapped with its table */
#define FSY_BINS_BASES 0u
#define FSY_BINS_POLAR_BASE_MASK 0x0000FFFFu
#define FSY_BINS_AZIMUTH_BASE_SHIFT 16u
#define FSY_BINS_AZIMUTH_BASE_MASK 0xFFFF0000u
#define FSY_BINS_SHIFTS 1u
#define FSY_BINS_POLAR_SHIFT_MASK 0x0000000Fu
#define FSY_BINS_AZIMUTH_SHIFT_SHIFT 4u
#define FSY_BINS_AZIMUTH_SHIFT_MASK 0x000000F0u
#define FSY_BINS_SHIFT_HIGH 15u

/* Prediction table entry 16 charge + momentum bin, charge 1 for a negative momentum code.
   Word 0 holds the signed offsets, word 1 the unsigned half-windows. */
#define FSY_PREDICT_ENTRY(charge, bin) (16u * (charge) + (bin))
#define FSY_PREDICT_BIN_HIGH 15u
#define FSY_PREDICT_OFFSETS 0u
#define FSY_PREDICT_WINDOWS 1u
#define FSY_PREDICT_POLAR_MASK 0x0000FFFFu
#define FSY_PREDICT_AZIMUTH_SHIFT 16u
#define FSY_PREDICT_AZIMUTH_MASK 0xFFFF0000u

/* Spy windows, read only, zero while nothing is frozen */
#define FSY_SPY_HIT_WORD(row, lane, half) (0x80000u + 0x40u * (row) + 8u * (lane) + 4u * (half))
#define FSY_SPY_SEGMENT_WORD(s, j) (0x81000u + 0x40u * (s) + 4u * (j))
#define FSY_SPY_LIST_WORD(region, entry, half) \
  (0x82000u + 0x40u * (region) + 8u * (entry) + 4u * (half))
#define FSY_SPY_STATUS_WORD(k) (0x83000u + 4u * (k))
#define FSY_SPY_ENTRY_WORDS 12u
#define FSY_SPY_ENTRY_WORD(lane, j) (0x84000u + 0x40u * (lane) + 4u * (j))
#define FSY_SPY_ENTRY_LOW_MASK 0x0000FFFFu
#define FSY_SPY_ENTRY_HIGH_SHIFT 16u
#define FSY_SPY_HALO_WORDS 4u
#define FSY_SPY_HALO_WORD(edge, j) (0x85000u + 0x10u * (edge) + 4u * (j))
#define FSY_SPY_HALO_PRESENT (1u << 0)
#define FSY_SPY_HALO_COMPLETE (1u << 1)
#define FSY_SPY_HALO_CAUSE_SHIFT 2u
#define FSY_SPY_HALO_CAUSE_MASK 0x0000000Cu
#define FSY_SPY_CLUSTER_WORD(cluster, half) (0x86000u + 8u * (cluster) + 4u * (half))
#define FSY_SPY_CLUSTER_STATE 0x86080u
#define FSY_SPY_CLUSTER_PRESENT (1u << 0)

/* Cluster beat, as sent on the cluster lane and read from the spy cluster window: shift the
   64-bit beat right, then mask */
#define FSY_CLUSTER_VALID_BIT 63u
#define FSY_CLUSTER_ENERGY_SHIFT 32u
#define FSY_CLUSTER_ENERGY_MASK 0x0000FFFFu
#define FSY_CLUSTER_AZIMUTH_SHIFT 16u
#define FSY_CLUSTER_AZIMUTH_MASK 0x0000FFFFu
#define FSY_CLUSTER_POLAR_MASK 0x0000FFFFu

/* Status beat 1 halo and union bits */
#define FSY_STATUS1_HALO_LOWER_COMPLETE_BIT 61u
#define FSY_STATUS1_HALO_UPPER_COMPLETE_BIT 62u
#define FSY_STATUS1_UNION_FORMED_BIT 63u

/* Time entry, as sent in a time beat and read from the spy entries window */
#define FSY_ENTRY_VALID (1u << 15)
#define FSY_ENTRY_LAYER_SHIFT 12u
#define FSY_ENTRY_LAYER_MASK 0x00007000u
#define FSY_ENTRY_WIRE_SHIFT 4u
#define FSY_ENTRY_WIRE_MASK 0x00000FF0u
#define FSY_ENTRY_BIN_MASK 0x0000000Fu

#endif
