// Register file

`include "fsy_assert.svh"

module fsy_regs
  import fsy_pkg::*;
  import fsy_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Write and read requests from the AXI-Lite slave, each payload held until its response
    input  logic                        write_req_i,
    input  logic      [AXIL_ADDR_W-1:0] write_addr_i,
    input  logic      [AXIL_DATA_W-1:0] write_wdata_i,
    input  logic      [            3:0] write_wstrb_i,
    output logic                        write_rsp_valid_o,
    output logic                        write_rsp_error_o,
    input  logic                        read_req_i,
    input  logic      [AXIL_ADDR_W-1:0] read_addr_i,
    output logic                        read_rsp_valid_o,
    output logic                        read_rsp_error_o,
    output logic      [AXIL_DATA_W-1:0] read_rsp_rdata_o,
    output cfg_t                        cfg_o,
    output calo_cfg_t                   calo_cfg_o,
    output logic      [            5:0] timeout_o,
    output logic                        time_enable_o,

    // Banks and swaps
    output logic       table_bank_next_o,
    output logic       mask_bank_next_o,
    input  logic       release_i,
    input  frame_ctl_t release_ctl_i,
    input  logic       refine_done_i,
    input  frame_ctl_t refine_ctl_i,
    input  logic       calo_done_i,
    input  frame_ctl_t calo_ctl_i,

    // Memory initialization
    input logic road_init_done_i,
    input logic coef_init_done_i,
    input logic spy_init_done_i,
    input logic polar_init_done_i,

    // Config bus, one pair per target
    output cfg_req_t shift_req_o,
    input  cfg_rsp_t shift_rsp_i,
    output cfg_req_t mask_req_o,
    input  cfg_rsp_t mask_rsp_i,
    output cfg_req_t road_req_o,
    input  cfg_rsp_t road_rsp_i,
    output cfg_req_t coef_req_o,
    input  cfg_rsp_t coef_rsp_i,
    output cfg_req_t spy_req_o,
    input  cfg_rsp_t spy_rsp_i,
    output cfg_req_t polar_req_o,
    input  cfg_rsp_t polar_rsp_i,
    output cfg_req_t calo_req_o,
    input  cfg_rsp_t calo_rsp_i,

    // Counters
    input count_events_t count_events_i,

    // Frame summary from the formatter
    input logic                   summary_valid_i,
    input summary_t               summary_i,
    input logic     [FRAME_W-1:0] summary_frame_i,

    // Error log sources
    input logic                         scrub_log_valid_i,
    input log_entry_t                   scrub_log_i,
    input logic                         spy_log_valid_i,
    input log_entry_t                   spy_log_i,
    input logic                         fifo_ded_i,
    input logic       [AXIL_DATA_W-1:0] fifo_ded_addr_i,

    // Status
    input logic [LANES-1:0] lane_locked_i,
    input logic             calo_locked_i,
    input logic [      6:0] fifo_frames_i,

    // Spy control and status
    output logic                   spy_arm_o,
    output logic                   spy_request_o,
    output summary_t               spy_trigger_o,
    input  logic                   spy_armed_i,
    input  logic                   spy_frozen_i,
    input  logic                   spy_freeze_i,
    input  logic     [FRAME_W-1:0] spy_frame_i,

    // Scrubber control
    output logic       scrub_enable_o,
    output logic [7:0] scrub_interval_o,

    output logic irq_o
);

  localparam logic [COUNTER_INDEX_W-1:0] ZERO_COUNTER = COUNTER_INDEX_W'(COUNTERS);
  localparam int unsigned LOG_SOURCES = 4;
  localparam logic [LOG_SUMMARY_W-1:0] LOG_DOUBLE = LOG_SUMMARY_W'(2);

  // Write path
  address_decode_t                                           write_decode;
  logic                                                      full_strobes;
  logic                                                      field_ok;
  logic                                                      register_write;
  logic                                                      register_write_q;
  logic                                                      write_answer_q;
  logic                                                      write_error_q;

  // Read path
  address_decode_t                                           read_decode;
  address_decode_t                                           read_decode_q;
  logic            [       AXIL_ADDR_W-1:0]                  read_addr_q;
  logic                                                      read_step_q;
  logic                                                      read_answer_q;
  logic            [       AXIL_DATA_W-1:0]                  register_rdata;
  logic            [       AXIL_DATA_W-1:0]                  read_rdata;
  logic                                                      read_error;

  // Window path
  logic                                                      write_window_q;
  cfg_target_e                                               write_target_q;
  logic                                                      write_bank_q;
  logic                                                      read_window_q;
  cfg_target_e                                               read_target_q;
  logic                                                      read_bank_q;
  logic                                                      read_first_q;
  logic                                                      window_free;
  logic                                                      grant_write;
  logic                                                      grant_read;
  cfg_target_e                                               grant_target;
  logic                                                      grant_bank;
  logic                                                      bank_writable;
  logic                                                      window_forward;
  logic                                                      window_refuse;
  logic                                                      window_rsp_valid_q;
  logic                                                      window_rsp_write_q;
  logic                                                      window_rsp_error_q;
  logic            [       AXIL_DATA_W-1:0]                  window_rsp_rdata_q;

  // Registers
  logic                                                      track_en_q;
  logic                                                      time_en_q;
  logic                                                      refine_en_q;
  share_cfg_t                                                share_q;
  window_cfg_t                                               window_q;
  logic                                                      polar_en_q;
  calo_cfg_t                                                 calo_q;
  logic            [       SUPERLAYERS-1:0][    COUNT_W-1:0] sl_min_q;
  logic            [           REGIONS-1:0][      SUM_W-1:0] region_min_q;
  logic            [           COUNT_W-1:0]                  dead_credit_q;
  logic            [                   1:0]                  bleed_q;
  logic            [           COUNT_W-1:0]                  filter_min_q;
  logic            [           SLOPE_W-1:0]                  slope_tol_q;
  logic            [         TIMEOUT_W-1:0]                  timeout_q;
  logic                                                      scrub_enable_q;
  logic            [  SCRUB_INTERVAL_W-1:0]                  scrub_interval_q;
  logic            [        IRQ_CAUSES-1:0]                  irq_status_q;
  logic            [        IRQ_CAUSES-1:0]                  irq_enable_q;
  summary_t                                                  spy_trigger_q;
  logic                                                      irq_q;
  logic                                                      init_done_q;

  // Commands
  logic                                                      table_swap;
  logic                                                      mask_swap;
  logic                                                      counter_clear_q;
  logic                                                      spy_arm_q;
  logic                                                      spy_request_q;
  logic                                                      log_pop_q;
  logic            [        IRQ_CAUSES-1:0]                  irq_clear;

  // Swaps and drain tracking
  logic                                                      table_bank_q;
  logic                                                      mask_bank_q;
  logic                                                      table_swap_busy;
  logic                                                      mask_swap_busy;

  // Config bus
  logic                                                      forward_q;
  cfg_target_e                                               forward_target_q;
  logic                                                      forward_write_q;
  logic            [       AXIL_ADDR_W-1:0]                  forward_addr_q;
  logic            [       AXIL_DATA_W-1:0]                  forward_wdata_q;
  cfg_req_t                                                  forward_req;
  cfg_rsp_t                                                  forward_rsp;

  // Counters
  count_events_t                                             events_q;
  logic            [          COUNTERS-1:0][AXIL_DATA_W-1:0] counters_q;
  logic            [2**COUNTER_INDEX_W-1:0][AXIL_DATA_W-1:0] counters_read;

  // Summary stage
  logic                                                      summary_valid_q;
  summary_t                                                  summary_q;
  logic            [           FRAME_W-1:0]                  summary_frame_q;
  logic                                                      fifo_ded_q;
  logic            [       AXIL_DATA_W-1:0]                  fifo_ded_addr_q;
  logic                                                      spy_freeze_q;

  // Error log
  logic            [       LOG_SOURCES-1:0]                  log_valid;
  log_entry_t      [       LOG_SOURCES-1:0]                  log_entries;
  logic                                                      log_head_valid;
  log_entry_t                                                log_head;
  logic            [       LOG_COUNT_W-1:0]                  log_count;
  logic            [        LOG_LOST_W-1:0]                  log_lost;
  logic                                                      log_lost_event;
  logic            [        IRQ_CAUSES-1:0]                  irq_events;

  // Decode a request address
  function automatic address_decode_t decode_address(logic [AXIL_ADDR_W-1:0] request_addr);
    address_decode_t                       decode;
    logic                                  is_register;
    logic                                  register_writable;
    logic                                  is_counter;
    logic            [COUNTER_INDEX_W-1:0] counter_index;
    logic                                  is_window;
    logic                                  window_mapped;
    cfg_target_e                           window_target;
    logic                                  window_bank;

    is_register = 1'b0;
    is_counter = 1'b0;
    is_window = 1'b0;
    window_mapped = 1'b0;
    window_bank = 1'b0;
    window_target = CFG_SHIFT;
    counter_index = '0;

    if (request_addr[1:0] == 2'b00) begin
      // Registers
      if (request_addr <= REG_LAST) begin
        is_register = 1'b1;
      end

      // Lane counters, the cluster lane's block last
      if (request_addr[AXIL_ADDR_W-1:8] == LANE_COUNTER_BASE[AXIL_ADDR_W-1:8] &&
          32'(request_addr[7:5]) <= CALO_LANE) begin
        is_counter = 1'b1;
        counter_index = 32'(request_addr[7:2]) < SECTOR_FIRST ?
            COUNTER_INDEX_W'(request_addr[7:2]) : ZERO_COUNTER;
      end

      // Sector counters
      if (request_addr[AXIL_ADDR_W-1:8] == SECTOR_COUNTER_BASE[AXIL_ADDR_W-1:8] &&
          32'(request_addr[7:2]) < SECTOR_COUNTERS) begin
        is_counter = 1'b1;
        counter_index = COUNTER_INDEX_W'(SECTOR_FIRST + 32'(request_addr[7:2]));
      end

      // Share counters
      if (request_addr[AXIL_ADDR_W-1:8] == SHARE_COUNTER_BASE[AXIL_ADDR_W-1:8] &&
          32'(request_addr[7:5]) < EDGES && 32'(request_addr[4:2]) < SHARE_COUNTERS) begin
        is_counter = 1'b1;
        counter_index = COUNTER_INDEX_W'(SHARE_FIRST + SHARE_COUNTERS * 32'(request_addr[7:5]) +
                                         32'(request_addr[4:2]));
      end

      // Shift table window with its nominal crossings and distance table
      if (request_addr[AXIL_ADDR_W-1:9] == SHIFT_BASE[AXIL_ADDR_W-1:9]) begin
        window_target = CFG_SHIFT;
        window_bank   = request_addr[8];
        case (request_addr[7:6])
          SHIFT_PART_PATTERNS, SHIFT_PART_NOMINAL: window_mapped = 32'(request_addr[5:2]) < SLOPES;
          SHIFT_PART_DISTANCE: window_mapped = 32'(request_addr[5:2]) < DISTANCE_WORDS;
          default: window_mapped = 1'b0;
        endcase
      end

      // Mask window
      if (request_addr[AXIL_ADDR_W-1:16] == MASK_BASE[AXIL_ADDR_W-1:16] &&
          request_addr[15:14] != 2'b00 && request_addr[15:14] != 2'b11) begin
        window_target = CFG_MASK;
        window_bank = request_addr[15];
        window_mapped = 32'(request_addr[12:2]) < SUPERLAYERS * MASK_SL_WORDS &&
            32'(request_addr[4:2]) < MASK_WORDS_PER_LAYER;
      end

      // Road window
      if (request_addr[AXIL_ADDR_W-1:16] == ROAD_BASE[AXIL_ADDR_W-1:16]) begin
        window_target = CFG_ROAD;
        window_bank   = request_addr[15];
        window_mapped = 32'(request_addr[14:8]) < POSITIONS && 32'(request_addr[7:5]) < SLOPE_BINS;
      end

      // Window mode word of each road bank, served by the road store
      if (request_addr[AXIL_ADDR_W-1:3] == ROAD_MODE_BASE[AXIL_ADDR_W-1:3]) begin
        window_target = CFG_ROAD;
        window_bank   = request_addr[2];
        window_mapped = 1'b1;
      end

      // Coefficient window
      if (request_addr[AXIL_ADDR_W-1:17] == COEF_BASE[AXIL_ADDR_W-1:17]) begin
        window_target = CFG_COEF;
        window_bank   = request_addr[16];
        window_mapped = 32'(request_addr[5:2]) < COEF_WORDS;
      end

      // Refinement table window
      if (request_addr[AXIL_ADDR_W-1:13] == POLAR_TABLE_BASE[AXIL_ADDR_W-1:13]) begin
        window_target = CFG_POLAR;
        window_bank   = request_addr[12];
        window_mapped = 1'b1;
      end

      // Refinement bin words of each table bank, served by the refinement unit
      if (request_addr[AXIL_ADDR_W-1:5] == POLAR_BINS_BASE[AXIL_ADDR_W-1:5]) begin
        window_target = CFG_POLAR;
        window_bank   = request_addr[4];
        window_mapped = 32'(request_addr[3:2]) < POLAR_BIN_WORDS;
      end

      // Prediction table window, served by the matching unit
      if (request_addr[AXIL_ADDR_W-1:9] == PREDICT_BASE[AXIL_ADDR_W-1:9]) begin
        window_target = CFG_CALO;
        window_bank   = request_addr[8];
        window_mapped = 1'b1;
      end

      // Spy windows
      if (request_addr[AXIL_ADDR_W-1:15] == SPY_HITS_BASE[AXIL_ADDR_W-1:15]) begin
        window_target = CFG_SPY;
        case (request_addr[14:12])
          SPY_HITS_BASE[14:12]:
          window_mapped = 32'(request_addr[11:6]) < HIT_BEATS && 32'(request_addr[5:3]) < LANES;
          SPY_SEGMENTS_BASE[14:12]:
          window_mapped = 32'(request_addr[11:6]) < SUPERLAYERS &&
              32'(request_addr[5:2]) < SEGMENT_WORDS;
          SPY_LISTS_BASE[14:12]: window_mapped = 32'(request_addr[11:6]) < REGIONS;
          SPY_STATUS_BASE[14:12]: window_mapped = 32'(request_addr[11:2]) < SPY_STATUS_WORDS;
          SPY_ENTRIES_BASE[14:12]:
          window_mapped = 32'(request_addr[11:6]) < LANES &&
              32'(request_addr[5:2]) < SPY_ENTRY_WORDS;
          SPY_HALOS_BASE[14:12]: window_mapped = 32'(request_addr[11:2]) < EDGES * SPY_HALO_WORDS;
          SPY_CLUSTERS_BASE[14:12]: window_mapped = 32'(request_addr[11:2]) <= SPY_CLUSTER_WORDS;
          default: window_mapped = 1'b0;
        endcase
      end
      is_window = window_mapped;
    end

    // Registers that take writes
    case (request_addr)
      REG_ID, REG_BUILD, REG_SIZES, REG_STATUS, REG_SPY_FRAME, REG_LOG_STATUS, REG_LOG_HEAD0,
          REG_LOG_HEAD1:
      register_writable = 1'b0;
      default: register_writable = is_register;
    endcase

    decode.is_register = is_register;
    decode.register_writable = register_writable;
    decode.is_counter = is_counter;
    decode.counter_index = counter_index;
    decode.is_window = is_window;
    decode.window_target = window_target;
    decode.window_bank = window_bank;
    return decode;
  endfunction

  // Decode the write
  assign write_decode = decode_address(write_addr_i);
  assign full_strobes = write_wstrb_i == 4'hF;
  assign register_write = write_req_i && write_decode.register_writable && full_strobes && field_ok;

  // Check the written fields
  always_comb begin
    field_ok = 1'b1;
    case (write_addr_i)
      REG_SL_MIN: begin
        for (int s = 0; s < SUPERLAYERS; s++) begin
          if (32'(write_wdata_i[SL_MIN_FIELD_W*s+:SL_MIN_FIELD_W]) < SL_MIN_LOW ||
              32'(write_wdata_i[SL_MIN_FIELD_W*s+:SL_MIN_FIELD_W]) > SL_MIN_HIGH) begin
            field_ok = 1'b0;
          end
        end
      end
      REG_REGION_MIN: begin
        for (int r = 0; r < REGIONS; r++) begin
          if (32'(write_wdata_i[REGION_MIN_FIELD_W*r+:REGION_MIN_FIELD_W]) < REGION_MIN_LOW ||
              32'(write_wdata_i[REGION_MIN_FIELD_W*r+:REGION_MIN_FIELD_W]) > REGION_MIN_HIGH) begin
            field_ok = 1'b0;
          end
        end
      end
      REG_DEAD_CREDIT: field_ok = 32'(write_wdata_i[COUNT_W-1:0]) <= DEAD_CREDIT_HIGH;
      REG_FILTER:
      field_ok = 32'(write_wdata_i[FILTER_BLEED+:FILTER_BLEED_W]) >= FILTER_BLEED_LOW &&
          32'(write_wdata_i[FILTER_MIN+:FILTER_MIN_W]) <= FILTER_MIN_HIGH;
      REG_LANE_TIMEOUT:
      field_ok = 32'(write_wdata_i[TIMEOUT_W-1:0]) >= TIMEOUT_MIN &&
          32'(write_wdata_i[TIMEOUT_W-1:0]) <= TIMEOUT_MAX;
      REG_SCRUB_CTRL: field_ok = write_wdata_i[SCRUB_INTERVAL+:SCRUB_INTERVAL_W] != '0;
      default: field_ok = 1'b1;
    endcase
  end

  // Stage the write
  // A register write takes effect a cycle after its decode, at the edge at which its response
  // rises. The log pop cannot act sooner, because the decode and the log's slot logic do not fit
  // one cycle together, and every other write acts at the same edge so that a read sees exactly
  // the writes accepted with it or before it. The clear, the pop and the spy commands leave as
  // registered pulses, which their targets take at that edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      register_write_q <= 1'b0;
      write_answer_q <= 1'b0;
      write_error_q <= 1'b0;
      counter_clear_q <= 1'b0;
      log_pop_q <= 1'b0;
      spy_arm_q <= 1'b0;
      spy_request_q <= 1'b0;
    end else begin
      register_write_q <= register_write;
      write_answer_q <= write_req_i && !write_decode.is_window;
      write_error_q <= !register_write;
      counter_clear_q <= register_write && write_addr_i == REG_CTRL &&
          write_wdata_i[CTRL_COUNTER_CLEAR];
      log_pop_q <= register_write && write_addr_i == REG_LOG_POP;
      spy_arm_q <= register_write && write_addr_i == REG_CTRL && write_wdata_i[CTRL_SPY_ARM];
      spy_request_q <= register_write && write_addr_i == REG_CTRL &&
          write_wdata_i[CTRL_SPY_REQUEST];
    end
  end

  // Decode the commands
  assign table_swap = register_write_q && write_addr_i == REG_CTRL &&
      write_wdata_i[CTRL_TABLE_SWAP];
  assign mask_swap = register_write_q && write_addr_i == REG_CTRL && write_wdata_i[CTRL_MASK_SWAP];
  assign irq_clear = register_write_q && write_addr_i == REG_IRQ_STATUS ?
      write_wdata_i[IRQ_CAUSES-1:0] : '0;

  // Write the registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_en_q <= 1'b0;
      time_en_q <= 1'b0;
      refine_en_q <= 1'b0;
      share_q <= '0;
      window_q <= '0;
      polar_en_q <= 1'b0;
      calo_q <= '0;
      sl_min_q <= {SUPERLAYERS{SL_MIN_DEFAULT}};
      region_min_q <= {REGIONS{REGION_MIN_DEFAULT}};
      dead_credit_q <= DEAD_CREDIT_DEFAULT;
      bleed_q <= BLEED_DEFAULT;
      filter_min_q <= FILTER_MIN_DEFAULT;
      slope_tol_q <= SLOPE_TOL_DEFAULT;
      timeout_q <= TIMEOUT_W'(TIMEOUT_DEFAULT);
      scrub_enable_q <= 1'b1;
      scrub_interval_q <= SCRUB_INTERVAL_DEFAULT;
      irq_enable_q <= '0;
      spy_trigger_q <= '0;
    end else begin
      if (register_write_q) begin
        case (write_addr_i)
          REG_CTRL: track_en_q <= write_wdata_i[CTRL_TRACK_EN];
          REG_SL_MIN: sl_min_q <= write_wdata_i[SUPERLAYERS*COUNT_W-1:0];
          REG_REGION_MIN: region_min_q <= write_wdata_i[REGIONS*SUM_W-1:0];
          REG_DEAD_CREDIT: dead_credit_q <= write_wdata_i[COUNT_W-1:0];
          REG_FILTER: begin
            bleed_q <= write_wdata_i[FILTER_BLEED+:FILTER_BLEED_W];
            filter_min_q <= write_wdata_i[FILTER_MIN+:FILTER_MIN_W];
          end
          REG_SLOPE_TOL: slope_tol_q <= write_wdata_i[SLOPE_TOL_W-1:0];
          REG_LANE_TIMEOUT: timeout_q <= write_wdata_i[TIMEOUT_W-1:0];
          REG_SCRUB_CTRL: begin
            scrub_enable_q   <= write_wdata_i[SCRUB_ENABLE];
            scrub_interval_q <= write_wdata_i[SCRUB_INTERVAL+:SCRUB_INTERVAL_W];
          end
          REG_IRQ_ENABLE: irq_enable_q <= write_wdata_i[IRQ_CAUSES-1:0];
          REG_SPY_TRIGGER: spy_trigger_q <= write_wdata_i[SUMMARY_W-1:0];
          REG_DRIFT_CTRL: begin
            time_en_q   <= write_wdata_i[DRIFT_TIME_EN];
            refine_en_q <= write_wdata_i[DRIFT_REFINE_EN];
          end
          REG_SHARE_CTRL: begin
            share_q.send <= write_wdata_i[SHARE_SEND_EN];
            share_q.receive[EDGE_LOWER] <= write_wdata_i[SHARE_RECV_LOWER_EN];
            share_q.receive[EDGE_UPPER] <= write_wdata_i[SHARE_RECV_UPPER_EN];
          end
          REG_WINDOW_CTRL: begin
            window_q.two_frame <= write_wdata_i[WINDOW_TWO_FRAME_EN];
            window_q.pos_tol   <= write_wdata_i[WINDOW_POS_TOL+:TOL_W];
            window_q.phi_tol   <= write_wdata_i[WINDOW_PHI_TOL+:TOL_W];
          end
          REG_POLAR_CTRL: polar_en_q <= write_wdata_i[POLAR_EN];
          REG_CALO_CTRL: begin
            calo_q.enable <= write_wdata_i[CALO_EN];
            calo_q.mom_shift <= write_wdata_i[CALO_MOM_SHIFT+:MOM_SHIFT_W];
            calo_q.e_min <= write_wdata_i[CALO_E_MIN+:ENERGY_W];
          end
          default: ;
        endcase
      end
    end
  end

  // Decode the read, and read two cycles later, so that the read sees every write accepted
  // with it or before it
  assign read_decode = decode_address(read_addr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_decode_q <= '0;
      read_addr_q   <= '0;
      read_step_q   <= 1'b0;
      read_answer_q <= 1'b0;
    end else begin
      if (read_req_i) begin
        read_decode_q <= read_decode;
        read_addr_q   <= read_addr_i;
      end
      read_step_q   <= read_req_i && !read_decode.is_window;
      read_answer_q <= read_step_q;
    end
  end

  // Read the registers
  always_comb begin
    register_rdata = '0;
    case (read_addr_q)
      REG_ID: register_rdata = ID_VALUE;
      REG_BUILD: register_rdata = BUILD_VALUE;
      REG_SIZES: register_rdata = SIZES_VALUE;
      REG_CTRL: register_rdata[CTRL_TRACK_EN] = track_en_q;
      REG_STATUS: begin
        register_rdata[STATUS_INIT_DONE] = init_done_q;
        register_rdata[STATUS_TABLE_SWAP_PENDING] = table_swap_busy;
        register_rdata[STATUS_MASK_SWAP_PENDING] = mask_swap_busy;
        register_rdata[STATUS_TABLE_BANK] = table_bank_q;
        register_rdata[STATUS_MASK_BANK] = mask_bank_q;
        register_rdata[STATUS_SPY_ARMED] = spy_armed_i;
        register_rdata[STATUS_SPY_FROZEN] = spy_frozen_i;
        register_rdata[STATUS_LANES_LOCKED+:LANES] = lane_locked_i;
        register_rdata[STATUS_CALO_LOCKED] = calo_locked_i;
        register_rdata[STATUS_FIFO_FRAMES+:STATUS_FIFO_FRAMES_W] = fifo_frames_i;
      end
      REG_SL_MIN: register_rdata = AXIL_DATA_W'(sl_min_q);
      REG_REGION_MIN: register_rdata = AXIL_DATA_W'(region_min_q);
      REG_DEAD_CREDIT: register_rdata = AXIL_DATA_W'(dead_credit_q);
      REG_FILTER: begin
        register_rdata[FILTER_BLEED+:FILTER_BLEED_W] = bleed_q;
        register_rdata[FILTER_MIN+:FILTER_MIN_W] = filter_min_q;
      end
      REG_SLOPE_TOL: register_rdata = AXIL_DATA_W'(slope_tol_q);
      REG_LANE_TIMEOUT: register_rdata = AXIL_DATA_W'(timeout_q);
      REG_SCRUB_CTRL: begin
        register_rdata[SCRUB_ENABLE] = scrub_enable_q;
        register_rdata[SCRUB_INTERVAL+:SCRUB_INTERVAL_W] = scrub_interval_q;
      end
      REG_IRQ_STATUS: register_rdata = AXIL_DATA_W'(irq_status_q);
      REG_IRQ_ENABLE: register_rdata = AXIL_DATA_W'(irq_enable_q);
      REG_SPY_TRIGGER: register_rdata = AXIL_DATA_W'(spy_trigger_q);
      REG_SPY_FRAME: register_rdata = spy_frame_i;
      REG_LOG_STATUS: begin
        register_rdata[LOG_COUNT_W-1:0] = log_count;
        register_rdata[LOG_LOST+:LOG_LOST_W] = log_lost;
      end
      REG_LOG_HEAD0: register_rdata = log_head.word;
      REG_LOG_HEAD1: begin
        register_rdata[LOG_VALID] = log_head_valid;
        register_rdata[LOG_KIND+:3] = log_head.kind;
        register_rdata[LOG_SUMMARY_W-1:0] = log_head.summary;
      end
      REG_DRIFT_CTRL: begin
        register_rdata[DRIFT_TIME_EN]   = time_en_q;
        register_rdata[DRIFT_REFINE_EN] = refine_en_q;
      end
      REG_SHARE_CTRL: begin
        register_rdata[SHARE_SEND_EN] = share_q.send;
        register_rdata[SHARE_RECV_LOWER_EN] = share_q.receive[EDGE_LOWER];
        register_rdata[SHARE_RECV_UPPER_EN] = share_q.receive[EDGE_UPPER];
      end
      REG_WINDOW_CTRL: begin
        register_rdata[WINDOW_TWO_FRAME_EN]   = window_q.two_frame;
        register_rdata[WINDOW_POS_TOL+:TOL_W] = window_q.pos_tol;
        register_rdata[WINDOW_PHI_TOL+:TOL_W] = window_q.phi_tol;
      end
      REG_POLAR_CTRL: register_rdata[POLAR_EN] = polar_en_q;
      REG_CALO_CTRL: begin
        register_rdata[CALO_EN] = calo_q.enable;
        register_rdata[CALO_MOM_SHIFT+:MOM_SHIFT_W] = calo_q.mom_shift;
        register_rdata[CALO_E_MIN+:ENERGY_W] = calo_q.e_min;
      end
      default: ;
    endcase
  end

  // Pick the register or the counter
  always_comb begin
    read_rdata = '0;
    if (read_decode_q.is_register) begin
      read_rdata = register_rdata;
    end
    if (read_decode_q.is_counter) begin
      read_rdata = counters_read[read_decode_q.counter_index];
    end
  end

  assign read_error = !(read_decode_q.is_register || read_decode_q.is_counter);

  // Queue window accesses for the config bus
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_window_q <= 1'b0;
      write_target_q <= CFG_SHIFT;
      write_bank_q <= 1'b0;
      read_window_q <= 1'b0;
      read_target_q <= CFG_SHIFT;
      read_bank_q <= 1'b0;
      read_first_q <= 1'b0;
    end else begin
      if (write_req_i && write_decode.is_window) begin
        write_window_q <= 1'b1;
        write_target_q <= write_decode.window_target;
        write_bank_q   <= write_decode.window_bank;
      end else if (grant_write) begin
        write_window_q <= 1'b0;
      end
      if (read_req_i && read_decode.is_window) begin
        read_window_q <= 1'b1;
        read_target_q <= read_decode.window_target;
        read_bank_q   <= read_decode.window_bank;
        read_first_q  <= !write_window_q && !(write_req_i && write_decode.is_window);
      end else if (grant_read) begin
        read_window_q <= 1'b0;
      end
    end
  end

  // Grant the config bus in order of arrival, the write first on a tie, once the stores are
  // initialized
  assign window_free  = init_done_q && !forward_q;
  assign grant_write  = window_free && write_window_q && !(read_window_q && read_first_q);
  assign grant_read   = window_free && read_window_q && !grant_write;
  assign grant_target = grant_write ? write_target_q : read_target_q;
  assign grant_bank   = grant_write ? write_bank_q : read_bank_q;

  // Refuse writes to an active bank or to a pair with a swap pending
  always_comb begin
    case (grant_target)
      CFG_SHIFT, CFG_MASK: bank_writable = !mask_swap_busy && grant_bank != mask_bank_q;
      CFG_ROAD, CFG_COEF, CFG_POLAR, CFG_CALO:
      bank_writable = !table_swap_busy && grant_bank != table_bank_q;
      default: bank_writable = 1'b0;
    endcase
  end

  assign window_forward = grant_read || grant_write && full_strobes && bank_writable;
  assign window_refuse  = grant_write && !window_forward;

  // Hold INIT_DONE once every store is initialized
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (road_init_done_i && coef_init_done_i && spy_init_done_i && polar_init_done_i) begin
      init_done_q <= 1'b1;
    end
  end

  // Swap the table and mask banks
  fsy_bank_swap u_table_swap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .swap_i        (table_swap),
      .release_i     (release_i),
      .release_bank_i(release_ctl_i.table_bank),
      .release_slot_i(release_ctl_i.slot),
      .done_i        (calo_done_i),
      .done_slot_i   (calo_ctl_i.slot),
      .bank_o        (table_bank_q),
      .bank_next_o   (table_bank_next_o),
      .busy_o        (table_swap_busy)
  );

  fsy_bank_swap u_mask_swap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .swap_i        (mask_swap),
      .release_i     (release_i),
      .release_bank_i(release_ctl_i.mask_bank),
      .release_slot_i(release_ctl_i.slot),
      .done_i        (refine_done_i),
      .done_slot_i   (refine_ctl_i.slot),
      .bank_o        (mask_bank_q),
      .bank_next_o   (mask_bank_next_o),
      .busy_o        (mask_swap_busy)
  );

  // Forward window accesses
  always_comb begin
    forward_req = '0;
    forward_req.valid = forward_q;
    forward_req.write = forward_write_q;
    forward_req.target = forward_target_q;
    forward_req.addr = forward_addr_q;
    forward_req.wdata = forward_wdata_q;
  end

  always_comb begin
    shift_req_o = '0;
    mask_req_o  = '0;
    road_req_o  = '0;
    coef_req_o  = '0;
    spy_req_o   = '0;
    polar_req_o = '0;
    calo_req_o  = '0;
    case (forward_target_q)
      CFG_SHIFT: shift_req_o = forward_req;
      CFG_MASK:  mask_req_o = forward_req;
      CFG_ROAD:  road_req_o = forward_req;
      CFG_COEF:  coef_req_o = forward_req;
      CFG_POLAR: polar_req_o = forward_req;
      CFG_CALO:  calo_req_o = forward_req;
      default:   spy_req_o = forward_req;
    endcase
  end

  always_comb begin
    case (forward_target_q)
      CFG_SHIFT: forward_rsp = shift_rsp_i;
      CFG_MASK:  forward_rsp = mask_rsp_i;
      CFG_ROAD:  forward_rsp = road_rsp_i;
      CFG_COEF:  forward_rsp = coef_rsp_i;
      CFG_POLAR: forward_rsp = polar_rsp_i;
      CFG_CALO:  forward_rsp = calo_rsp_i;
      default:   forward_rsp = spy_rsp_i;
    endcase
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
      forward_target_q <= CFG_SHIFT;
      forward_write_q <= 1'b0;
      forward_addr_q <= '0;
      forward_wdata_q <= '0;
    end else if (window_forward) begin
      forward_q <= 1'b1;
      forward_target_q <= grant_target;
      forward_write_q <= grant_write;
      forward_addr_q <= grant_write ? write_addr_i : read_addr_i;
      forward_wdata_q <= write_wdata_i;
    end else if (forward_req.valid && forward_rsp.ready) begin
      forward_q <= 1'b0;
    end
  end

  // Answer window accesses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_rsp_valid_q <= 1'b0;
      window_rsp_write_q <= 1'b0;
      window_rsp_error_q <= 1'b0;
      window_rsp_rdata_q <= '0;
    end else begin
      window_rsp_valid_q <= 1'b0;
      if (window_refuse) begin
        window_rsp_valid_q <= 1'b1;
        window_rsp_write_q <= 1'b1;
        window_rsp_error_q <= 1'b1;
        window_rsp_rdata_q <= '0;
      end else if (forward_req.valid && forward_rsp.ready) begin
        window_rsp_valid_q <= 1'b1;
        window_rsp_write_q <= forward_write_q;
        window_rsp_error_q <= forward_rsp.error;
        window_rsp_rdata_q <= forward_write_q ? '0 : forward_rsp.rdata;
      end
    end
  end

  // Respond on each channel
  assign write_rsp_valid_o = write_answer_q || window_rsp_valid_q && window_rsp_write_q;
  assign write_rsp_error_o = write_answer_q ? write_error_q : window_rsp_error_q;
  assign read_rsp_valid_o  = read_answer_q || window_rsp_valid_q && !window_rsp_write_q;
  assign read_rsp_error_o  = read_answer_q ? read_error : window_rsp_error_q;
  assign read_rsp_rdata_o  = read_answer_q ? read_rdata : window_rsp_rdata_q;

  // Register the event inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      summary_valid_q <= 1'b0;
      summary_q <= '0;
      summary_frame_q <= '0;
      fifo_ded_q <= 1'b0;
      fifo_ded_addr_q <= '0;
      spy_freeze_q <= 1'b0;
    end else begin
      events_q <= count_events_i;
      summary_valid_q <= summary_valid_i;
      summary_q <= summary_i;
      summary_frame_q <= summary_frame_i;
      fifo_ded_q <= fifo_ded_i;
      fifo_ded_addr_q <= fifo_ded_addr_i;
      spy_freeze_q <= spy_freeze_i;
    end
  end

  // Event counters
  fsy_counters u_counters (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .events_i  (events_q),
      .clear_i   (counter_clear_q),
      .counters_o(counters_q)
  );

  // Pad the counters to a power of two for the read
  always_comb begin
    counters_read = '0;
    counters_read[COUNTERS-1:0] = counters_q;
  end

  // Form the log entries
  always_comb begin
    log_valid = '0;
    log_entries = '0;

    log_valid[0] = summary_valid_q && summary_q != '0;
    log_entries[0].kind = LOG_FRAME;
    log_entries[0].summary = LOG_SUMMARY_W'(summary_q);
    log_entries[0].word = summary_frame_q;

    log_valid[1] = scrub_log_valid_i;
    log_entries[1] = scrub_log_i;

    log_valid[2] = fifo_ded_q;
    log_entries[2].kind = LOG_FIFO;
    log_entries[2].summary = LOG_DOUBLE;
    log_entries[2].word = fifo_ded_addr_q;

    log_valid[3] = spy_log_valid_i;
    log_entries[3] = spy_log_i;
  end

  fsy_err_log #(
      .SOURCES(LOG_SOURCES)
  ) u_err_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entry_valid_i(log_valid),
      .entry_i      (log_entries),
      .pop_i        (log_pop_q),
      .head_valid_o (log_head_valid),
      .head_o       (log_head),
      .count_o      (log_count),
      .lost_o       (log_lost),
      .lost_event_o (log_lost_event)
  );

  // Collect the interrupt causes
  always_comb begin
    irq_events = '0;
    irq_events[IRQ_LANE_ERROR] = summary_valid_q && summary_q.lane_error;
    irq_events[IRQ_INPUT_GAP] = summary_valid_q && summary_q.input_gap;
    irq_events[IRQ_FIFO_DROP] = events_q.fifo_dropped;
    irq_events[IRQ_OVERFLOW] = summary_valid_q &&
        (summary_q.region_overflow || summary_q.track_overflow);
    irq_events[IRQ_ECC_CORRECTED] = events_q.road_sec != '0 || events_q.coef_sec != '0 ||
        events_q.polar_sec || events_q.fifo_sec || events_q.spy_sec || events_q.scrub_sec;
    irq_events[IRQ_ECC_UNCORRECTABLE] = events_q.road_ded != '0 || events_q.coef_ded != '0 ||
        events_q.polar_ded || events_q.fifo_ded || events_q.spy_ded || events_q.scrub_ded;
    irq_events[IRQ_LOG_LOST] = log_lost_event;
    irq_events[IRQ_SPY_FROZEN] = spy_freeze_q;
    irq_events[IRQ_LATE_FRAME] = events_q.late_frame;
    // Raise the sequence cause as each lane sequence error is counted, since a completion
    // discarded as late reaches no frame summary
    irq_events[IRQ_SEQUENCE] = events_q.lane_seq != '0 || events_q.calo_seq ||
        summary_valid_q && summary_q.restart;
    irq_events[IRQ_CADENCE] = events_q.lane_cadence != '0 || events_q.calo_cadence;
    irq_events[IRQ_HALO] = summary_valid_q && summary_q.halo != '0;
    irq_events[IRQ_CALO] = summary_valid_q && summary_q.calo != CALO_NONE;
  end

  // Set, clear and raise the interrupt, the event winning over the clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // Outputs
  always_comb begin
    cfg_o = '0;
    cfg_o.sl_min = sl_min_q;
    cfg_o.region_min = region_min_q;
    cfg_o.dead_credit = dead_credit_q;
    cfg_o.bleed = bleed_q;
    cfg_o.filter_min = filter_min_q;
    cfg_o.slope_tol = slope_tol_q;
    cfg_o.track_on = track_en_q && init_done_q;
    cfg_o.refine_on = refine_en_q;
    cfg_o.polar_on = polar_en_q;
    cfg_o.share = share_q;
    cfg_o.window = window_q;
  end

  assign calo_cfg_o = calo_q;
  assign timeout_o = timeout_q;
  assign time_enable_o = time_en_q;
  assign spy_arm_o = spy_arm_q;
  assign spy_request_o = spy_request_q;
  assign spy_trigger_o = spy_trigger_q;
  assign scrub_enable_o = scrub_enable_q;
  assign scrub_interval_o = scrub_interval_q;
  assign irq_o = irq_q;

  // Writes use only the writable and window fields of the decode, and the read stage only the
  // register and counter fields
  logic [2*$bits(address_decode_t)-1:0] unused_decode;
  assign unused_decode = {write_decode, read_decode_q};

  // Only the slot and banks of a frame's control are needed
  logic [3*$bits(frame_ctl_t)-1:0] unused_ctl;
  assign unused_ctl = {release_ctl_i, refine_ctl_i, calo_ctl_i};

  // Each channel has one access in the register file
  `FSY_ASSERT(
      OneWrite,
      write_req_i |-> !register_write_q && !write_answer_q && !write_window_q && !(forward_q && forward_write_q) && !(window_rsp_valid_q && window_rsp_write_q),
      clk_i, rst_ni)
  `FSY_ASSERT(
      OneRead,
      read_req_i |-> !read_step_q && !read_answer_q && !read_window_q && !(forward_q && !forward_write_q) && !(window_rsp_valid_q && !window_rsp_write_q),
      clk_i, rst_ni)
  `FSY_ASSERT(OneWriteAnswer, !(write_answer_q && window_rsp_valid_q && window_rsp_write_q), clk_i,
              rst_ni)
  `FSY_ASSERT(OneReadAnswer, !(read_answer_q && window_rsp_valid_q && !window_rsp_write_q), clk_i,
              rst_ni)

  // Register and counter accesses are answered at a fixed time, whatever the window path holds
  `FSY_ASSERT(RegisterWriteInTime, write_req_i && !write_decode.is_window |=> write_rsp_valid_o,
              clk_i, rst_ni)
  `FSY_ASSERT(RegisterReadInTime, read_req_i && !read_decode.is_window |=> ##1 read_rsp_valid_o,
              clk_i, rst_ni)
  `FSY_ASSERT(WriteEffectAnswered, register_write_q |-> write_rsp_valid_o, clk_i, rst_ni)
  `FSY_ASSERT(PopAnswered, log_pop_q |-> write_rsp_valid_o && !write_rsp_error_o, clk_i, rst_ni)
  `FSY_ASSERT(ClearAnswered, counter_clear_q |-> write_rsp_valid_o && !write_rsp_error_o, clk_i,
              rst_ni)

  // Window accesses wait for the initializer and go out one at a time in order of arrival
  `FSY_ASSERT(WindowAfterInit, grant_write || grant_read |-> init_done_q && !forward_q, clk_i,
              rst_ni)
  `FSY_ASSERT(WriteFirstOnTie, grant_read |-> !write_window_q || read_first_q, clk_i, rst_ni)
  `FSY_ASSERT(OneTarget, $onehot0({shift_req_o.valid, mask_req_o.valid, road_req_o.valid,
                                   coef_req_o.valid, spy_req_o.valid, polar_req_o.valid,
                                   calo_req_o.valid}), clk_i, rst_ni)
  `FSY_ASSERT(ForwardHeld, forward_req.valid && !forward_rsp.ready |=> forward_req.valid && $stable
                           (forward_req), clk_i, rst_ni)
  `FSY_ASSERT(WritableBankOnly, window_forward && grant_write |-> grant_target != CFG_SPY, clk_i,
              rst_ni)

  // Refinement table writes reach only a writable bank of the table pair
  `FSY_ASSERT(
      PolarWriteWritable,
      window_forward && grant_write && grant_target == CFG_POLAR |-> !table_swap_busy && grant_bank != table_bank_q,
      clk_i, rst_ni)
  `FSY_ASSERT(PolarHeldUntilInit, polar_req_o.valid |-> init_done_q && polar_init_done_i, clk_i,
              rst_ni)
  `FSY_ASSERT(PolarEnableReadBack,
              register_write_q && write_addr_i == REG_POLAR_CTRL |=> cfg_o.polar_on == $past
              (write_wdata_i[POLAR_EN]), clk_i, rst_ni)

  // Prediction table writes reach only a writable bank of the table pair
  `FSY_ASSERT(
      CaloWriteWritable,
      window_forward && grant_write && grant_target == CFG_CALO |-> !table_swap_busy && grant_bank != table_bank_q,
      clk_i, rst_ni)
  `FSY_ASSERT(CaloCtrlReadBack,
              register_write_q && write_addr_i == REG_CALO_CTRL |=> calo_cfg_o.e_min == $past
              (write_wdata_i[CALO_E_MIN+:ENERGY_W]), clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {write_rsp_valid_o, read_rsp_valid_o, irq_o, table_bank_next_o,
                                   mask_bank_next_o}, clk_i, rst_ni)

endmodule
