// Register map

package fsy_reg_pkg;

  import fsy_pkg::*;

  // Register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 20'h00000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD = 20'h00004;
  localparam logic [AXIL_ADDR_W-1:0] REG_SIZES = 20'h00008;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 20'h0000C;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 20'h00010;
  localparam logic [AXIL_ADDR_W-1:0] REG_SL_MIN = 20'h00014;
  localparam logic [AXIL_ADDR_W-1:0] REG_REGION_MIN = 20'h00018;
  localparam logic [AXIL_ADDR_W-1:0] REG_DEAD_CREDIT = 20'h0001C;
  localparam logic [AXIL_ADDR_W-1:0] REG_FILTER = 20'h00020;
  localparam logic [AXIL_ADDR_W-1:0] REG_SLOPE_TOL = 20'h00024;
  localparam logic [AXIL_ADDR_W-1:0] REG_LANE_TIMEOUT = 20'h00028;
  localparam logic [AXIL_ADDR_W-1:0] REG_SCRUB_CTRL = 20'h0002C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 20'h00030;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 20'h00034;
  localparam logic [AXIL_ADDR_W-1:0] REG_SPY_TRIGGER = 20'h00038;
  localparam logic [AXIL_ADDR_W-1:0] REG_SPY_FRAME = 20'h0003C;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOG_STATUS = 20'h00040;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOG_HEAD0 = 20'h00044;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOG_HEAD1 = 20'h00048;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOG_POP = 20'h0004C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DRIFT_CTRL = 20'h00050;
  localparam logic [AXIL_ADDR_W-1:0] REG_SHARE_CTRL = 20'h00054;
  localparam logic [AXIL_ADDR_W-1:0] REG_WINDOW_CTRL = 20'h00058;
  localparam logic [AXIL_ADDR_W-1:0] REG_POLAR_CTRL = 20'h0005C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CALO_CTRL = 20'h00060;
  localparam logic [AXIL_ADDR_W-1:0] REG_LAST = REG_CALO_CTRL;

  // Register values
  localparam logic [AXIL_DATA_W-1:0] BUILD_VALUE = {VERSION, 8'(SLOPES), 16'(WIRES)};
  localparam logic [AXIL_DATA_W-1:0] SIZES_VALUE = {16'(CLASSES), 16'(ROADS_PER_BANK)};

  // CTRL fields
  localparam int unsigned CTRL_TRACK_EN = 0;
  localparam int unsigned CTRL_TABLE_SWAP = 8;
  localparam int unsigned CTRL_MASK_SWAP = 9;
  localparam int unsigned CTRL_COUNTER_CLEAR = 10;
  localparam int unsigned CTRL_SPY_ARM = 11;
  localparam int unsigned CTRL_SPY_REQUEST = 12;

  // STATUS fields
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_TABLE_SWAP_PENDING = 1;
  localparam int unsigned STATUS_MASK_SWAP_PENDING = 2;
  localparam int unsigned STATUS_TABLE_BANK = 3;
  localparam int unsigned STATUS_MASK_BANK = 4;
  localparam int unsigned STATUS_SPY_ARMED = 5;
  localparam int unsigned STATUS_SPY_FROZEN = 6;
  localparam int unsigned STATUS_LANES_LOCKED = 8;
  localparam int unsigned STATUS_CALO_LOCKED = 14;
  localparam int unsigned STATUS_FIFO_FRAMES = 16;
  localparam int unsigned STATUS_FIFO_FRAMES_W = 7;

  // DRIFT_CTRL fields
  localparam int unsigned DRIFT_TIME_EN = 0;
  localparam int unsigned DRIFT_REFINE_EN = 1;

  // SHARE_CTRL fields
  localparam int unsigned SHARE_SEND_EN = 0;
  localparam int unsigned SHARE_RECV_LOWER_EN = 1;
  localparam int unsigned SHARE_RECV_UPPER_EN = 2;

  // WINDOW_CTRL fields
  localparam int unsigned WINDOW_TWO_FRAME_EN = 0;
  localparam int unsigned WINDOW_POS_TOL = 4;
  localparam int unsigned WINDOW_PHI_TOL = 8;

  // POLAR_CTRL fields
  localparam int unsigned POLAR_EN = 0;

  // CALO_CTRL fields
  localparam int unsigned CALO_EN = 0;
  localparam int unsigned CALO_MOM_SHIFT = 4;
  localparam int unsigned CALO_E_MIN = 16;

  // Threshold fields and ranges
  localparam int unsigned SL_MIN_FIELD_W = 3;
  localparam int unsigned SL_MIN_LOW = 4;
  localparam int unsigned SL_MIN_HIGH = 6;
  localparam int unsigned REGION_MIN_FIELD_W = 4;
  localparam int unsigned REGION_MIN_LOW = 8;
  localparam int unsigned REGION_MIN_HIGH = 12;
  localparam int unsigned DEAD_CREDIT_HIGH = 6;
  localparam int unsigned FILTER_BLEED = 0;
  localparam int unsigned FILTER_BLEED_W = 2;
  localparam int unsigned FILTER_BLEED_LOW = 1;
  localparam int unsigned FILTER_MIN = 4;
  localparam int unsigned FILTER_MIN_W = 3;
  localparam int unsigned FILTER_MIN_HIGH = 6;
  localparam int unsigned SLOPE_TOL_W = 4;
  localparam int unsigned TIMEOUT_W = 6;

  // SCRUB_CTRL fields
  localparam int unsigned SCRUB_ENABLE = 0;
  localparam int unsigned SCRUB_INTERVAL = 4;
  localparam int unsigned SCRUB_INTERVAL_W = 8;
  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_DEFAULT = 8'd16;

  // Interrupt causes
  localparam int unsigned IRQ_LANE_ERROR = 0;
  localparam int unsigned IRQ_INPUT_GAP = 1;
  localparam int unsigned IRQ_FIFO_DROP = 2;
  localparam int unsigned IRQ_OVERFLOW = 3;
  localparam int unsigned IRQ_ECC_CORRECTED = 4;
  localparam int unsigned IRQ_ECC_UNCORRECTABLE = 5;
  localparam int unsigned IRQ_LOG_LOST = 6;
  localparam int unsigned IRQ_SPY_FROZEN = 7;
  localparam int unsigned IRQ_LATE_FRAME = 8;
  localparam int unsigned IRQ_SEQUENCE = 9;
  localparam int unsigned IRQ_CADENCE = 10;
  localparam int unsigned IRQ_HALO = 11;
  localparam int unsigned IRQ_CALO = 12;
  localparam int unsigned IRQ_CAUSES = 13;

  // LOG fields
  localparam int unsigned LOG_COUNT_W = 6;
  localparam int unsigned LOG_LOST = 16;
  localparam int unsigned LOG_LOST_W = 16;
  localparam int unsigned LOG_VALID = 31;
  localparam int unsigned LOG_KIND = 28;
  localparam int unsigned LOG_SUMMARY_W = SUMMARY_W;

  // Counters
  localparam logic [AXIL_ADDR_W-1:0] LANE_COUNTER_BASE = 20'h00100;
  localparam int unsigned LANE_COUNTERS = 8;
  localparam logic [AXIL_ADDR_W-1:0] SECTOR_COUNTER_BASE = 20'h00200;
  localparam int unsigned SECTOR_COUNTERS = 30;
  localparam logic [AXIL_ADDR_W-1:0] SHARE_COUNTER_BASE = 20'h00300;
  localparam int unsigned SHARE_COUNTERS = 5;

  localparam int unsigned LANE_CNT_CRC = 0;
  localparam int unsigned LANE_CNT_TIMEOUT = 1;
  localparam int unsigned LANE_CNT_SEQUENCE = 2;
  localparam int unsigned LANE_CNT_CADENCE = 3;
  localparam int unsigned LANE_CNT_OVERRUN = 4;
  localparam int unsigned LANE_CNT_LATE = 5;
  localparam int unsigned LANE_CNT_SKEWED = 6;
  localparam int unsigned LANE_CNT_MISALIGNED = 7;

  localparam int unsigned CNT_FRAMES_RELEASED = 0;
  localparam int unsigned CNT_FRAMES_DISCARDED = 1;
  localparam int unsigned CNT_INPUT_GAPS = 2;
  localparam int unsigned CNT_RESTARTS = 3;
  localparam int unsigned CNT_FIFO_DROPPED = 4;
  localparam int unsigned CNT_GAP_MERGES = 5;
  localparam int unsigned CNT_REGION_OVERFLOWS = 6;
  localparam int unsigned CNT_TRACK_OVERFLOWS = 7;
  localparam int unsigned CNT_ROAD_SEC = 8;
  localparam int unsigned CNT_ROAD_DED = 9;
  localparam int unsigned CNT_COEF_SEC = 10;
  localparam int unsigned CNT_COEF_DED = 11;
  localparam int unsigned CNT_FIFO_SEC = 12;
  localparam int unsigned CNT_FIFO_DED = 13;
  localparam int unsigned CNT_SPY_SEC = 14;
  localparam int unsigned CNT_SPY_DED = 15;
  localparam int unsigned CNT_SCRUB_SEC = 16;
  localparam int unsigned CNT_SCRUB_DED = 17;
  localparam int unsigned CNT_LATE_FRAMES = 18;
  localparam int unsigned CNT_FRAMES_SENT = 19;
  localparam int unsigned CNT_TRACKS_SENT = 20;
  localparam int unsigned CNT_UNION_FRAMES = 21;
  localparam int unsigned CNT_UNION_MISSES = 22;
  localparam int unsigned CNT_REPEATS = 23;
  localparam int unsigned CNT_POLAR_SEC = 24;
  localparam int unsigned CNT_POLAR_DED = 25;
  localparam int unsigned CNT_CALO_ABSENT = 26;
  localparam int unsigned CNT_CALO_LATE = 27;
  localparam int unsigned CNT_CALO_REPLACED = 28;
  localparam int unsigned CNT_TRACKS_MATCHED = 29;

  localparam int unsigned SHARE_CNT_GOOD = 0;
  localparam int unsigned SHARE_CNT_BAD = 1;
  localparam int unsigned SHARE_CNT_LATE = 2;
  localparam int unsigned SHARE_CNT_MISSING = 3;
  localparam int unsigned SHARE_CNT_REPLACED = 4;

  // The cluster lane's block follows the hit lanes' and counts as a hit lane's in its first four
  // places. The rest of its block reads zero.
  localparam int unsigned CALO_LANE = LANES;
  localparam int unsigned CALO_LANE_COUNTERS = 4;

  // Counter file: hit lane counters, the cluster lane's, sector counters, then share counters by
  // receive port. The cluster lane's counters sit where lane 6's first four would, so a lane
  // counter's index is its word offset in the lane blocks.
  localparam int unsigned CALO_LANE_FIRST = LANES * LANE_COUNTERS;
  localparam int unsigned SECTOR_FIRST = CALO_LANE_FIRST + CALO_LANE_COUNTERS;
  localparam int unsigned SHARE_FIRST = SECTOR_FIRST + SECTOR_COUNTERS;
  localparam int unsigned COUNTERS = SHARE_FIRST + EDGES * SHARE_COUNTERS;

  // Counter index, with one index past the counters that reads zero
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS + 1);

  // Table windows
  localparam logic [AXIL_ADDR_W-1:0] SHIFT_BASE = 20'h01000;
  localparam logic [1:0] SHIFT_PART_PATTERNS = 2'd0;
  localparam logic [1:0] SHIFT_PART_NOMINAL = 2'd1;
  localparam logic [1:0] SHIFT_PART_DISTANCE = 2'd2;
  localparam int unsigned DISTANCE_WORDS = 2;
  localparam logic [AXIL_ADDR_W-1:0] MASK_BASE = 20'h04000;
  localparam int unsigned MASK_SL_WORDS = 48;
  localparam logic [AXIL_ADDR_W-1:0] ROAD_BASE = 20'h20000;
  localparam logic [AXIL_ADDR_W-1:0] ROAD_MODE_BASE = 20'h30000;
  localparam logic [AXIL_ADDR_W-1:0] COEF_BASE = 20'h40000;
  localparam logic [AXIL_ADDR_W-1:0] POLAR_TABLE_BASE = 20'h60000;
  localparam logic [AXIL_ADDR_W-1:0] POLAR_BINS_BASE = 20'h62000;
  localparam logic [AXIL_ADDR_W-1:0] PREDICT_BASE = 20'h63000;

  // Spy windows
  localparam logic [AXIL_ADDR_W-1:0] SPY_HITS_BASE = 20'h80000;
  localparam logic [AXIL_ADDR_W-1:0] SPY_SEGMENTS_BASE = 20'h81000;
  localparam logic [AXIL_ADDR_W-1:0] SPY_LISTS_BASE = 20'h82000;
  localparam logic [AXIL_ADDR_W-1:0] SPY_STATUS_BASE = 20'h83000;
  localparam logic [AXIL_ADDR_W-1:0] SPY_ENTRIES_BASE = 20'h84000;
  localparam logic [AXIL_ADDR_W-1:0] SPY_HALOS_BASE = 20'h85000;
  localparam logic [AXIL_ADDR_W-1:0] SPY_CLUSTERS_BASE = 20'h86000;
  localparam int unsigned SPY_STATUS_WORDS = 4;
  localparam int unsigned SPY_HALO_WORDS = 4;
  localparam int unsigned SPY_CLUSTER_WORDS = 2 * CLUSTERS;
  localparam int unsigned SPY_ENTRY_WORDS = ENTRY_PLACES * $bits(time_entry_t) / AXIL_DATA_W;

  // Window word counts in this build
  localparam int unsigned MASK_WORDS_PER_LAYER = WIRES / 32;
  localparam int unsigned SEGMENT_WORDS = WIRES / 32;

  // Decoded request address
  typedef struct packed {
    logic                       is_register;
    logic                       register_writable;
    logic                       is_counter;
    logic [COUNTER_INDEX_W-1:0] counter_index;
    logic                       is_window;
    cfg_target_e                window_target;
    logic                       window_bank;
  } address_decode_t;

endpackage
