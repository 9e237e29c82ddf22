// Forsythia-TF shared definitions

package fsy_pkg;

  // Build constants
`ifdef FSY_SMALL
  localparam int unsigned WIRES = 128;
  localparam int unsigned SLOPES = 8;
  localparam bit SMALL_BUILD = 1'b1;
`else
  localparam int unsigned WIRES = 256;
  localparam int unsigned SLOPES = 16;
  localparam bit SMALL_BUILD = 1'b0;
`endif

  localparam int unsigned LANES = 6;
  localparam int unsigned SUPERLAYERS = 6;
  localparam int unsigned LAYERS = 6;
  localparam int unsigned REGIONS = 3;
  localparam int unsigned BEAT_BITS = 64;
  localparam int unsigned BEATS_PER_LAYER = WIRES / BEAT_BITS;
  localparam int unsigned HIT_BEATS = LAYERS * BEATS_PER_LAYER;
  localparam int unsigned LANE_FRAME_BEATS = HIT_BEATS + 2;
  localparam int unsigned POSITIONS = WIRES / 2;
  localparam int unsigned SLOPE_BINS = SLOPES / 2;
  localparam int unsigned ROAD_ENTRIES = 8;
  localparam int unsigned ROADS_PER_BANK = POSITIONS * SLOPE_BINS * ROAD_ENTRIES;
  localparam int unsigned ROAD_ROWS_PER_BANK = POSITIONS * SLOPE_BINS;
  localparam int unsigned CLASSES = 1024;
  localparam int unsigned COEFS = 21;
  localparam int unsigned COEF_WORDS = (COEFS + 1) / 2;
  localparam int unsigned PHI_OFFSETS = 16;
  localparam int unsigned PHI_CENTER = 8;
  localparam int unsigned SEG_CAP = 8;
  localparam int unsigned TRACK_CAP = 16;
  localparam int unsigned CODES = 3;
  localparam int unsigned FIT_TERMS = 6;
  localparam int unsigned FIT_FRAC = 8;

  // Drift-time refinement
  localparam int unsigned TIME_BEATS_MAX = 6;
  localparam int unsigned TIME_BEATS_W = 3;
  localparam int unsigned ENTRIES_PER_BEAT = 4;
  localparam int unsigned ENTRY_PLACES = TIME_BEATS_MAX * ENTRIES_PER_BEAT;
  localparam int unsigned DRIFT_BINS = 16;
  localparam int unsigned DRIFT_BIN_W = 4;
  localparam int unsigned DISTANCE_W = 4;
  localparam int unsigned NOMINAL_W = 5;
  localparam int unsigned CORR_W = 6;
  localparam int unsigned SUBCELL_BITS = 4;
  localparam int unsigned FIT_OFFSET_W = 14;
  localparam int unsigned FIT_SCALE = FIT_FRAC + SUBCELL_BITS;

  // Segment sharing with the neighbouring sectors, edge 0 lower and edge 1 upper
  localparam int unsigned EDGES = 2;
  localparam int unsigned EDGE_LOWER = 0;
  localparam int unsigned EDGE_UPPER = 1;
  localparam int unsigned BAND = 8;
  localparam int unsigned BAND_REGIONS = 2;
  localparam int unsigned BAND_SOURCES = 4;
  localparam int unsigned BAND_FIELD_W = 6;
  localparam int unsigned BAND_BITS = BAND_REGIONS * BAND * BAND_FIELD_W;
  localparam int unsigned SHARE_BEATS = 3;
  localparam int unsigned SHARE_TOLERANCE = 12;
  localparam logic [15:0] SHARE_MARKER = 16'hF5C3;
  localparam int unsigned EXT_POS_W = 9;

  // Schedule of the halo in cycles from the pairers' done: the compactor's done follows COMPACT_STEPS
  // later, the last send beat SEND_LAST_STEP later and the frame's halo HALO_STEP later, which is
  // HALO_DELAY after the compactor's done
  localparam int unsigned COMPACT_STEPS = 4;
  localparam int unsigned SEND_LAST_STEP = 3;
  localparam int unsigned HALO_STEP = SEND_LAST_STEP + SHARE_TOLERANCE + 3;
  localparam int unsigned HALO_DELAY = HALO_STEP - COMPACT_STEPS;

  // Field widths, fixed across builds so record layouts never change
  localparam int unsigned WIRE_W = 8;
  localparam int unsigned POS_W = 7;
  localparam int unsigned SLOPE_W = 4;
  localparam int unsigned BIN_W = 3;
  localparam int unsigned ENTRY_W = 3;
  localparam int unsigned PHI_W = 4;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned SUM_W = 4;
  localparam int unsigned CLASS_W = 10;
  localparam int unsigned ROAD_ADDR_W = POS_W + BIN_W + ENTRY_W;
  localparam int unsigned OFFSET_W = 10;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned CODE_W = 16;
  localparam int unsigned FRAME_W = 32;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned BEAT_IDX_W = 5;
  localparam int unsigned SEG_INDEX_W = 3;
  localparam int unsigned BUFFER_BEATS = HIT_BEATS + TIME_BEATS_MAX;

  // Lane frame buffers. A lane holds up to two completions that no window has taken, and a third
  // buffer keeps a taken frame until its release.
  localparam int unsigned LANE_BUFFERS = 3;
  localparam int unsigned LANE_BUFFER_W = 2;

  // Frame context slots
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = 3;

  // Polar-angle refinement table, polar bin by azimuth bin in each table bank
  localparam int unsigned POLAR_BINS = 32;
  localparam int unsigned POLAR_BIN_W = 5;
  localparam int unsigned POLAR_WORDS = POLAR_BINS * POLAR_BINS;
  localparam int unsigned POLAR_SHIFT_W = 4;
  localparam int unsigned POLAR_BIN_WORDS = 2;

  // Cycles from a fitted track, or the fitter's done, to the refined track or the refinement's done
  localparam int unsigned POLAR_DELAY = 6;

  // Calorimeter cluster lane and matching
  localparam logic [7:0] CALO_LANE_ID = 8'd6;
  localparam int unsigned CLUSTERS = 16;
  localparam int unsigned CLUSTER_INDEX_W = 4;
  localparam int unsigned CLUSTER_COUNT_W = 5;
  localparam int unsigned ENERGY_W = 16;
  localparam int unsigned CALO_FRAME_BEATS = CLUSTERS + 2;
  localparam int unsigned CALO_BUFFERS = 4;
  localparam int unsigned MOMENTUM_BINS = 16;
  localparam int unsigned MOM_SHIFT_W = 4;
  localparam int unsigned PREDICT_ENTRIES = 2 * MOMENTUM_BINS;
  localparam int unsigned PREDICT_ENTRY_W = 5;

  // Cycles from a refined track, or the refinement's done, to its match or the matching's done. The
  // refinement and the matching together may take the cycles that the tightest frame leaves between
  // the fitter's done and its match beat.
  localparam int unsigned CALO_DELAY = 8;
  localparam int unsigned MATCH_BUDGET = 20;

  // Cycle timestamps
  localparam int unsigned TIME_W = 16;

  // Lane timing
  localparam int unsigned SKEW_WINDOW = 8;
  localparam int unsigned RELEASE_FLOOR = 24;
  localparam int unsigned CADENCE_MIN = 26;
  localparam int unsigned TIMEOUT_DEFAULT = 32;
  localparam int unsigned TIMEOUT_MIN = 8;
  localparam int unsigned TIMEOUT_MAX = 40;

  // Latency from the anchor trailer beat to the last output beat
  localparam int unsigned LATENCY = 157;
  localparam int unsigned RELEASE_RESERVE = 40;

  // Output FIFO
  localparam int unsigned FIFO_FRAMES = 64;
  localparam int unsigned FIFO_GAP_RECORDS = 2 * FIFO_FRAMES;
  localparam int unsigned STATUS_BEATS = 2;
  localparam int unsigned MATCH_BEATS = 1;
  localparam int unsigned TRAILER_BEATS = 1;
  localparam int unsigned MAX_PACKET_BEATS = STATUS_BEATS + TRACK_CAP + MATCH_BEATS + TRAILER_BEATS;

  // Store places of one frame: a full packet and two gap records
  localparam int unsigned FIFO_BEATS_PER_SLOT = MAX_PACKET_BEATS + FIFO_GAP_RECORDS / FIFO_FRAMES;
  localparam int unsigned FIFO_BEATS = FIFO_FRAMES * FIFO_BEATS_PER_SLOT;

  // Register bus
  localparam int unsigned AXIL_ADDR_W = 20;
  localparam int unsigned AXIL_DATA_W = 32;

  // Lane frame markers
  localparam logic [15:0] HEADER_MARKER = 16'hF5A1;
  localparam logic [15:0] TRAILER_MARKER = 16'hF5AE;

  // Identification
  localparam logic [31:0] ID_VALUE = 32'h4653_5954;
  localparam logic [3:0] VERSION_MAJOR = 4'd1;
  localparam logic [3:0] VERSION_MINOR = 4'd5;
  localparam logic [7:0] VERSION = {VERSION_MAJOR, VERSION_MINOR};

  // Lane status code in the status record
  typedef enum logic [2:0] {
    LANE_OK = 3'd0,
    LANE_CRC = 3'd1,
    LANE_TIMEOUT = 3'd2,
    LANE_LATE = 3'd3,
    LANE_SKEWED = 3'd4,
    LANE_MISALIGNED = 3'd5,
    LANE_OVERRUN = 3'd6,
    LANE_ABSENT = 3'd7
  } lane_code_e;

  // Record type in TUSER
  typedef enum logic [1:0] {
    REC_STATUS = 2'd0,
    REC_TRACK = 2'd1,
    REC_GAP_FIFO = 2'd2,
    REC_GAP_INPUT = 2'd3
  } rec_type_e;

  typedef struct packed {
    logic ecc_error;
    logic merged;
    rec_type_e kind;
  } tuser_t;

  localparam int unsigned TUSER_W = $bits(tuser_t);

  // Sharing control, part of the frame snapshot
  typedef struct packed {
    logic [EDGES-1:0] receive;
    logic send;
  } share_cfg_t;

  // Two-frame hit window control, part of the frame snapshot
  localparam int unsigned TOL_W = 2;

  typedef struct packed {
    logic [TOL_W-1:0] phi_tol;
    logic [TOL_W-1:0] pos_tol;
    logic two_frame;
  } window_cfg_t;

  // Cluster matching control, snapshotted per frame at release beside cfg_t
  typedef struct packed {
    logic [ENERGY_W-1:0] e_min;
    logic [MOM_SHIFT_W-1:0] mom_shift;
    logic enable;
  } calo_cfg_t;

  // Datapath registers, snapshotted per frame at release
  typedef struct packed {
    window_cfg_t window;
    logic [SUPERLAYERS-1:0][COUNT_W-1:0] sl_min;
    logic [REGIONS-1:0][SUM_W-1:0] region_min;
    logic [COUNT_W-1:0] dead_credit;
    logic [1:0] bleed;
    logic [COUNT_W-1:0] filter_min;
    logic [SLOPE_W-1:0] slope_tol;
    logic track_on;
    logic refine_on;
    logic polar_on;
    share_cfg_t share;
  } cfg_t;

  // Frame control that travels with every start strobe
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic union_formed;
    logic mask_bank;
    logic table_bank;
    cfg_t cfg;
  } frame_ctl_t;

  // Lane receiver to aligner
  typedef struct packed {
    logic we;
    logic [LANE_BUFFER_W-1:0] buffer;
    logic [BEAT_IDX_W-1:0] beat;
    logic [BEAT_BITS-1:0] data;
  } lane_write_t;

  typedef enum logic [1:0] {
    LANE_EV_NONE  = 2'd0,
    LANE_EV_DONE  = 2'd1,
    LANE_EV_ABORT = 2'd2
  } lane_event_e;

  typedef enum logic [1:0] {
    ABORT_CRC = 2'd0,
    ABORT_TIMEOUT = 2'd1,
    ABORT_OVERRUN = 2'd2
  } abort_cause_e;

  typedef struct packed {
    lane_event_e kind;
    logic crc_ok;
    abort_cause_e cause;
    logic seq_error;
    logic cadence_error;
    logic [LANE_BUFFER_W-1:0] buffer;
    logic [TIME_BEATS_W-1:0] time_beats;
    logic [FRAME_W-1:0] frame;
    logic [TIME_W-1:0] stamp;
  } lane_event_t;

  typedef struct packed {
    logic locked;
    logic in_frame;
    logic [LANE_BUFFERS-1:0] held;
  } lane_state_t;

  // Aligner to frame context
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [LANES-1:0][2:0] lane_code;
    logic [LANES-1:0] lane_seq;
    logic restart;
    logic gap_valid;
    logic [FRAME_W-1:0] gap_first;
    logic [FRAME_W-1:0] gap_last;
    logic [TIME_W-1:0] anchor;
  } frame_info_t;

  // Superlayer hit planes
  typedef logic [LAYERS-1:0][WIRES-1:0] sl_plane_t;

  // Finder output, one pattern per cycle
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [LAYERS-1:0]  hits;
  } pattern_cell_t;

  // Suppressor output per cell
  typedef struct packed {
    logic valid;
    logic [COUNT_W-1:0] count;
    logic [SLOPE_W-1:0] lo;
    logic [SLOPE_W-1:0] hi;
    logic [LAYERS-1:0] hits;
  } seg_cell_t;

  // Region segment per axial cell
  typedef struct packed {
    logic valid;
    logic [PHI_W-1:0] phi;
    logic [SUM_W-1:0] sum;
    logic [SLOPE_W-1:0] lo_axial;
    logic [SLOPE_W-1:0] lo_stereo;
    logic [LAYERS-1:0] hits_axial;
    logic [LAYERS-1:0] hits_stereo;
  } rseg_cell_t;

  // Compactor list entry
  typedef struct packed {
    logic valid;
    logic [WIRE_W-1:0] axial_wire;
    logic [PHI_W-1:0] phi;
    logic [SUM_W-1:0] sum;
    logic [SLOPE_W-1:0] lo_axial;
    logic [SLOPE_W-1:0] lo_stereo;
    logic [LAYERS-1:0] hits_axial;
    logic [LAYERS-1:0] hits_stereo;
  } rseg_t;

  typedef rseg_t [SEG_CAP-1:0] rseg_list_t;

  // Band field of one two-cell position next to an edge
  typedef struct packed {
    logic valid;
    logic wire_bit;
    logic [PHI_W-1:0] phi;
  } band_field_t;

  // Pairer result of one axial cell next to an edge, as the send unit takes it
  typedef struct packed {
    logic valid;
    logic [PHI_W-1:0] phi;
  } band_cell_t;

  // Cells of the bands, region (middle, outer), edge, then cell from the edge's lowest wire
  typedef band_cell_t [BAND_REGIONS-1:0][EDGES-1:0][2*BAND-1:0] band_cells_t;

  // Band of one edge, middle region in 0 and outer in 1, position j of the band in [j]
  typedef band_field_t [BAND_REGIONS-1:0][BAND-1:0] band_t;

  // Halo state of one edge of a frame
  typedef enum logic [1:0] {
    HALO_NONE = 2'd0,
    HALO_MISSING = 2'd1,
    HALO_BAD = 2'd2,
    HALO_DEGRADED = 2'd3
  } halo_cause_e;

  typedef struct packed {
    logic present;
    logic complete;
    halo_cause_e cause;
    band_t band;
  } halo_t;

  typedef halo_t [EDGES-1:0] halo_pair_t;

  // Receive port events, one counter each
  typedef struct packed {
    logic replaced;
    logic missing;
    logic late;
    logic bad;
    logic good;
  } share_events_t;

  // Time entry of a lane frame
  typedef struct packed {
    logic valid;
    logic [2:0] layer;
    logic [WIRE_W-1:0] wire_number;
    logic [DRIFT_BIN_W-1:0] bin;
  } time_entry_t;

  typedef time_entry_t [ENTRY_PLACES-1:0] entry_list_t;

  // Refinement tables, one of each per mask bank
  typedef logic [LAYERS-1:0][NOMINAL_W-1:0] nominal_pattern_t;
  typedef nominal_pattern_t [SLOPES-1:0] nominal_table_t;
  typedef logic [DRIFT_BINS-1:0][DISTANCE_W-1:0] distance_table_t;

  // Correction of one superlayer segment, 1/16 cell
  typedef struct packed {
    logic refined;
    logic [CORR_W-1:0] value;
  } corr_t;

  // Corrections of one region segment, axial in 0 and stereo in 1
  typedef corr_t [1:0] rseg_corr_t;

  // Road store entry
  typedef struct packed {
    logic reserved;
    logic [CLASS_W-1:0] class_id;
    logic [2:0] outer_len;
    logic [POS_W-1:0] outer_low;
    logic [2:0] middle_len;
    logic [POS_W-1:0] middle_low;
    logic valid;
  } road_t;

  // Road address in the track record
  typedef struct packed {
    logic [POS_W-1:0]   pos;
    logic [BIN_W-1:0]   bin;
    logic [ENTRY_W-1:0] entry;
  } road_addr_t;

  // Linker to fitter
  typedef struct packed {
    logic [FIT_TERMS-1:0][OFFSET_W-1:0] offset;
    logic [REGIONS-1:0] halo;
    logic [REGIONS-1:0][SEG_INDEX_W-1:0] rseg_index;
    logic [CLASS_W-1:0] class_id;
    road_addr_t road;
  } match_t;

  // Fitter output
  typedef struct packed {
    logic refined;
    logic coef_error;
    logic saturated;
    road_addr_t road;
    logic [CODE_W-1:0] azimuth;
    logic [CODE_W-1:0] polar;
    logic [CODE_W-1:0] momentum;
  } track_t;

  // Bin word of one table bank for the polar-angle refinement
  typedef struct packed {
    logic [POLAR_SHIFT_W-1:0] azimuth_shift;
    logic [POLAR_SHIFT_W-1:0] polar_shift;
    logic [CODE_W-1:0] azimuth_base;
    logic [CODE_W-1:0] polar_base;
  } polar_bins_t;

  // Refinement events of one frame
  typedef struct packed {
    logic polar_ded;
    logic polar_sec;
  } polar_flags_t;

  // Cluster beat
  typedef struct packed {
    logic valid;
    logic [ENERGY_W-1:0] energy;
    logic [CODE_W-1:0] azimuth;
    logic [CODE_W-1:0] polar;
  } cluster_t;

  typedef cluster_t [CLUSTERS-1:0] cluster_list_t;

  // Cause of a frame's absent clusters
  typedef enum logic [1:0] {
    CALO_NONE = 2'd0,
    CALO_MISSING = 2'd1,
    CALO_BAD = 2'd2
  } calo_cause_e;

  // Clusters of one frame at its cluster deadline, qualified under the frame's E_MIN
  typedef struct packed {
    calo_cfg_t cfg;
    logic present;
    calo_cause_e cause;
    logic [CLUSTER_COUNT_W-1:0] count;
    logic [CLUSTERS-1:0] qualify;
    cluster_list_t clusters;
  } calo_frame_t;

  // Prediction table entry, bus word 0 in bits 31:0 and word 1 in bits 63:32
  typedef struct packed {
    logic [CODE_W-1:0] azimuth_window;
    logic [CODE_W-1:0] polar_window;
    logic [CODE_W-1:0] azimuth_offset;
    logic [CODE_W-1:0] polar_offset;
  } predict_t;

  // Matching result of one frame
  typedef struct packed {
    logic enable;
    logic present;
    calo_cause_e cause;
    logic [CLUSTER_COUNT_W-1:0] count;
    logic [TRACK_CAP-1:0] matched;
    logic [TRACK_CAP-1:0][CLUSTER_INDEX_W-1:0] index;
  } calo_result_t;

  // Output beat
  typedef struct packed {
    logic last;
    tuser_t user;
    logic [BEAT_BITS-1:0] data;
  } beat_t;

  // Status record
  typedef struct packed {
    logic restart;
    logic tracking_off;
    logic coef_ded;
    logic road_ded;
    logic track_overflow;
    logic [REGIONS-1:0] region_overflow;
    logic [LANES-1:0] lane_seq;
    logic [LANES-1:0][2:0] lane_code;
    logic [FRAME_W-1:0] frame;
  } status0_t;

  typedef struct packed {
    logic union_formed;
    logic [EDGES-1:0] halo_complete;
    logic mask_bank;
    logic table_bank;
    logic [4:0] track_count;
    logic [REGIONS-1:0][3:0] region_count;
    logic [SUPERLAYERS-1:0][6:0] sl_count;
  } status1_t;

  typedef struct packed {
    logic [FRAME_W-1:0] last;
    logic [FRAME_W-1:0] first;
  } gap_record_t;

  // Frame trailer, the last beat of a frame packet
  typedef struct packed {
    logic [31:0] reserved_high;
    logic [TRACK_CAP-1:0] matched;
    logic [4:0] reserved_low;
    logic [CLUSTER_COUNT_W-1:0] calo_count;
    calo_cause_e calo_cause;
    logic calo_present;
    logic calo_on;
    logic polar_ded;
    logic polar_on;
  } trailer_t;

  // Match beat, track t's cluster index in bits 4t+3:4t
  typedef logic [TRACK_CAP-1:0][CLUSTER_INDEX_W-1:0] match_beat_t;

  typedef track_t track_record_t;

  // Per-frame flags reported by the units
  typedef struct packed {logic [SUPERLAYERS-1:0][6:0] sl_count;} seg_flags_t;

  typedef struct packed {
    logic [REGIONS-1:0] overflow;
    logic [REGIONS-1:0][3:0] count;
  } region_flags_t;

  typedef struct packed {
    logic road_ded;
    logic road_sec;
    logic overflow;
    logic [4:0] count;
  } link_flags_t;

  typedef struct packed {
    logic coef_ded;
    logic coef_sec;
  } fit_flags_t;

  // Internal configuration bus
  typedef enum logic [2:0] {
    CFG_SHIFT = 3'd0,
    CFG_MASK  = 3'd1,
    CFG_ROAD  = 3'd2,
    CFG_COEF  = 3'd3,
    CFG_SPY   = 3'd4,
    CFG_POLAR = 3'd5,
    CFG_CALO  = 3'd6
  } cfg_target_e;

  typedef struct packed {
    logic valid;
    logic write;
    cfg_target_e target;
    logic [AXIL_ADDR_W-1:0] addr;
    logic [AXIL_DATA_W-1:0] wdata;
  } cfg_req_t;

  typedef struct packed {
    logic ready;
    logic error;
    logic [AXIL_DATA_W-1:0] rdata;
  } cfg_rsp_t;

  // Scrub port of the road and coefficient stores
  localparam int unsigned STORE_RAM_W = 4;
  localparam int unsigned STORE_ROW_W = 12;

  typedef struct packed {
    logic valid;
    logic [STORE_RAM_W-1:0] ram;
    logic [STORE_ROW_W-1:0] row;
  } scrub_req_t;

  typedef struct packed {
    logic valid;
    logic corrected;
    logic uncorrectable;
    logic [STORE_RAM_W-1:0] ram;
    logic [STORE_ROW_W-1:0] row;
  } scrub_rsp_t;

  // Counter increments, assembled at the top level
  typedef struct packed {
    logic [LANES-1:0] lane_crc;
    logic [LANES-1:0] lane_timeout;
    logic [LANES-1:0] lane_seq;
    logic [LANES-1:0] lane_cadence;
    logic [LANES-1:0] lane_overrun;
    logic [LANES-1:0] lane_late;
    logic [LANES-1:0] lane_skewed;
    logic [LANES-1:0] lane_misaligned;
    logic released;
    logic discarded;
    logic input_gap;
    logic restart;
    logic fifo_dropped;
    logic gap_merge;
    logic region_overflow;
    logic track_overflow;
    logic [3:0] road_sec;
    logic [3:0] road_ded;
    logic [3:0] coef_sec;
    logic [3:0] coef_ded;
    logic fifo_sec;
    logic fifo_ded;
    logic spy_sec;
    logic spy_ded;
    logic scrub_sec;
    logic scrub_ded;
    logic late_frame;
    logic frame_sent;
    logic track_sent;
    logic union_formed;
    logic union_missed;
    logic [3:0] repeats;
    logic polar_sec;
    logic polar_ded;
    share_events_t [EDGES-1:0] share;
    logic calo_crc;
    logic calo_timeout;
    logic calo_seq;
    logic calo_cadence;
    logic calo_absent;
    logic calo_late;
    logic calo_replaced;
    logic track_matched;
  } count_events_t;

  // Frame summary bits
  localparam int unsigned SUMMARY_W = 19;

  typedef struct packed {
    calo_cause_e calo;
    logic polar_ded;
    logic polar_sec;
    halo_cause_e [EDGES-1:0] halo;
    logic late;
    logic coef_ded;
    logic coef_sec;
    logic road_ded;
    logic road_sec;
    logic track_overflow;
    logic region_overflow;
    logic lane_seq;
    logic restart;
    logic input_gap;
    logic lane_error;
  } summary_t;

  // Error log entry
  typedef enum logic [2:0] {
    LOG_FRAME = 3'd0,
    LOG_SCRUB_ROAD = 3'd1,
    LOG_SCRUB_COEF = 3'd2,
    LOG_FIFO = 3'd3,
    LOG_SPY = 3'd4,
    LOG_SCRUB_POLAR = 3'd5
  } log_kind_e;

  typedef struct packed {
    log_kind_e kind;
    logic [SUMMARY_W-1:0] summary;
    logic [31:0] word;
  } log_entry_t;

  // Shift table entry: layer l offset in bits 3l+2:3l, signed
  localparam int unsigned SHIFT_OFFSET_W = 3;
  typedef logic [LAYERS-1:0][SHIFT_OFFSET_W-1:0] shift_pattern_t;
  typedef shift_pattern_t [SLOPES-1:0] shift_table_t;

  // Default shift table, ordered by slope, layer 0 as reference
  function automatic shift_pattern_t default_pattern(input int unsigned index);
    int offsets[6];
    shift_pattern_t pattern;
    case (index)
      0: offsets = '{0, 0, 0, -1, -1, -2};
      1: offsets = '{0, -1, -1, -2, -2, -2};
      2: offsets = '{0, -1, 0, -1, -1, -2};
      3: offsets = '{0, -1, -1, -2, -1, -2};
      4: offsets = '{0, 0, 0, -1, -1, -1};
      5: offsets = '{0, -1, -1, -1, -1, -2};
      6: offsets = '{0, -1, 0, -1, -1, -1};
      7: offsets = '{0, 0, 0, -1, 0, -1};
      8: offsets = '{0, 0, 0, 0, 0, -1};
      9: offsets = '{0, -1, -1, -1, -1, -1};
      10: offsets = '{0, -1, 0, -1, 0, -1};
      11: offsets = '{0, 0, 0, 0, 0, 0};
      12: offsets = '{0, -1, 0, -1, 0, 0};
      13: offsets = '{0, 0, 0, 0, 1, 0};
      14: offsets = '{0, -1, 0, 0, 0, 0};
      default: offsets = '{0, 0, 1, 0, 1, 0};
    endcase
    for (int layer = 0; layer < LAYERS; layer++) begin
      pattern[layer] = SHIFT_OFFSET_W'(offsets[layer]);
    end
    return pattern;
  endfunction

  function automatic shift_table_t default_shift_table();
    shift_table_t table_value;
    for (int slope = 0; slope < SLOPES; slope++) begin
      table_value[slope] = default_pattern(slope);
    end
    return table_value;
  endfunction

  // Register defaults
  localparam logic [COUNT_W-1:0] SL_MIN_DEFAULT = 3'd4;
  localparam logic [SUM_W-1:0] REGION_MIN_DEFAULT = 4'd8;
  localparam logic [COUNT_W-1:0] DEAD_CREDIT_DEFAULT = 3'd2;
  localparam logic [1:0] BLEED_DEFAULT = 2'd2;
  localparam logic [COUNT_W-1:0] FILTER_MIN_DEFAULT = 3'd2;
  localparam logic [SLOPE_W-1:0] SLOPE_TOL_DEFAULT = 4'd7;

  function automatic cfg_t default_cfg();
    cfg_t cfg;
    cfg.sl_min = {SUPERLAYERS{SL_MIN_DEFAULT}};
    cfg.region_min = {REGIONS{REGION_MIN_DEFAULT}};
    cfg.dead_credit = DEAD_CREDIT_DEFAULT;
    cfg.bleed = BLEED_DEFAULT;
    cfg.filter_min = FILTER_MIN_DEFAULT;
    cfg.slope_tol = SLOPE_TOL_DEFAULT;
    cfg.track_on = 1'b0;
    cfg.refine_on = 1'b0;
    cfg.polar_on = 1'b0;
    cfg.share = '0;
    cfg.window = '0;
    return cfg;
  endfunction

endpackage
