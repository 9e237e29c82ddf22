// Spy buffer

`include "fsy_assert.svh"

module fsy_spy
  import fsy_pkg::*;
  import fsy_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic     tables_ready_i,
    input logic     arm_i,
    input logic     request_i,
    input summary_t trigger_i,
    input logic     close_i,
    input logic     handover_i,

    // Release, and the raw frame from the cycle after it
    input logic                          release_i,
    input frame_ctl_t                    release_ctl_i,
    input sl_plane_t   [SUPERLAYERS-1:0] raw_i,
    input entry_list_t [      LANES-1:0] entries_i,

    // Superlayer segments
    input logic                                    seg_done_i,
    input frame_ctl_t                              seg_ctl_i,
    input logic       [SUPERLAYERS-1:0][WIRES-1:0] seg_i,

    // Kept region lists
    input logic                     list_done_i,
    input frame_ctl_t               list_ctl_i,
    input rseg_list_t [REGIONS-1:0] list_i,

    // Halos of both edges
    input logic       halo_valid_i,
    input frame_ctl_t halo_ctl_i,
    input halo_pair_t halo_i,

    // Clusters of each frame at its cluster deadline
    input logic        clusters_valid_i,
    input frame_ctl_t  clusters_ctl_i,
    input calo_frame_t clusters_i,

    // Status from the formatter
    input logic                                       summary_valid_i,
    input logic     [      SLOT_W-1:0]                summary_slot_i,
    input summary_t                                   summary_i,
    input logic     [     FRAME_W-1:0]                summary_frame_i,
    input logic     [STATUS_BEATS-1:0][BEAT_BITS-1:0] status_i,

    // Spy windows
    input  cfg_req_t cfg_req_i,
    output cfg_rsp_t cfg_rsp_o,

    // Status
    output logic               init_done_o,
    output logic               armed_o,
    output logic               frozen_o,
    output logic               freeze_o,
    output logic [FRAME_W-1:0] frame_o,

    // Errors
    output logic       sec_o,
    output logic       ded_o,
    output logic       log_valid_o,
    output log_entry_t log_o
);

  localparam int unsigned WORD_W = AXIL_DATA_W;
  localparam int unsigned CHECK_W = fsy_secded_pkg::check_width(WORD_W);
  localparam int unsigned WORD_CODE_W = WORD_W + CHECK_W;

  // Hit RAM: one row per hit beat of all six lanes
  localparam int unsigned HIT_ROW_W = $clog2(HIT_BEATS);
  localparam int unsigned HIT_ROWS = SLOTS * (2 ** HIT_ROW_W);
  localparam int unsigned HIT_ADDR_W = $clog2(HIT_ROWS);
  localparam int unsigned HIT_WORDS = LANES * BEAT_BITS / WORD_W;
  localparam int unsigned HIT_WORD_W = $clog2(HIT_WORDS);

  // Segment RAM: six bitmap rows, six list rows, one status row, one halo row, four cluster rows
  // and one cluster state row per slot
  localparam int unsigned SEG_WORDS = 8;
  localparam int unsigned SEG_WORD_W = $clog2(SEG_WORDS);
  localparam int unsigned LIST_ROW = SUPERLAYERS;
  localparam int unsigned LIST_ROWS = 2 * REGIONS;
  localparam int unsigned STATUS_ROW = LIST_ROW + LIST_ROWS;
  localparam int unsigned HALO_ROW = STATUS_ROW + 1;
  localparam int unsigned CLUSTERS_PER_ROW = SEG_WORDS / 2;
  localparam int unsigned CLUSTER_ROW = HALO_ROW + 1;
  localparam int unsigned CLUSTER_ROWS = CLUSTERS / CLUSTERS_PER_ROW;
  localparam int unsigned CLUSTER_ROW_W = $clog2(CLUSTER_ROWS);
  localparam int unsigned CLUSTER_STATE_ROW = CLUSTER_ROW + CLUSTER_ROWS;
  localparam int unsigned SEG_ROW_W = $clog2(CLUSTER_STATE_ROW + 1);
  localparam int unsigned SEG_ROWS = SLOTS * (2 ** SEG_ROW_W);
  localparam int unsigned SEG_ADDR_W = $clog2(SEG_ROWS);
  localparam int unsigned HALO_BAND_WORDS = BAND_BITS / WORD_W;
  localparam int unsigned ENTRIES_PER_ROW = SEG_WORDS / 2;
  localparam int unsigned BURST_W = 3;

  // Entry RAM: one row per lane's entry list
  localparam int unsigned ENTRY_WORDS = SPY_ENTRY_WORDS;
  localparam int unsigned ENTRY_WORD_W = $clog2(ENTRY_WORDS);
  localparam int unsigned ENTRY_ROW_W = $clog2(LANES);
  localparam int unsigned ENTRY_ROWS = SLOTS * (2 ** ENTRY_ROW_W);
  localparam int unsigned ENTRY_ADDR_W = $clog2(ENTRY_ROWS);

  localparam int unsigned LARGER_ROWS = HIT_ROWS > SEG_ROWS ? HIT_ROWS : SEG_ROWS;
  localparam int unsigned INIT_ROWS = LARGER_ROWS > ENTRY_ROWS ? LARGER_ROWS : ENTRY_ROWS;
  localparam int unsigned INIT_W = $clog2(INIT_ROWS + 1);
  localparam logic [SUMMARY_W-1:0] LOG_DOUBLE = SUMMARY_W'(2);
  localparam int unsigned COMMAND_DELAY = 4;

  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_READ,
    BUS_DONE
  } bus_state_e;

  typedef enum logic [1:0] {
    SPY_RAM_HITS,
    SPY_RAM_SEGMENTS,
    SPY_RAM_ENTRIES
  } spy_ram_e;

  // Arming and freezing
  logic                                                            armed_q;
  logic                                                            frozen_q;
  logic                                                            freeze_q;
  logic                                                            frame_armed_q;
  logic       [ COMMAND_DELAY-1:0]                                 arm_pipe_q;
  logic       [ COMMAND_DELAY-1:0]                                 request_pipe_q;
  summary_t   [ COMMAND_DELAY-1:0]                                 trigger_pipe_q;
  logic                                                            arm_wait_q;
  logic                                                            request_wait_q;
  summary_t                                                        trigger_wait_q;
  logic                                                            queued_q;
  logic                                                            queued_arm_q;
  logic                                                            queued_request_q;
  summary_t                                                        queued_trigger_q;
  logic                                                            closed_arm;
  logic                                                            closed_request;
  summary_t                                                        closed_trigger;
  logic                                                            arm_due_q;
  logic                                                            request_due_q;
  summary_t                                                        trigger_due_q;
  logic                                                            wake;
  logic       [         SLOTS-1:0]                                 captured_q;
  logic       [         SLOTS-1:0]                                 requested_q;
  logic       [         SLOTS-1:0]                                 rearmed_q;
  summary_t   [         SLOTS-1:0]                                 trigger_q;
  logic       [        SLOT_W-1:0]                                 frozen_slot_q;
  logic       [       FRAME_W-1:0]                                 frame_q;
  logic                                                            summary_arms;
  logic                                                            summary_armed;
  logic                                                            freeze;
  logic                                                            capture;
  logic                                                            overwrite;

  // Initialization
  logic       [        INIT_W-1:0]                                 init_row_q;
  logic                                                            init_done_q;

  // Hit copy
  logic                                                            copy_start_q;
  logic       [        SLOT_W-1:0]                                 copy_start_slot_q;
  logic                                                            copy_q;
  logic       [        SLOT_W-1:0]                                 copy_slot_q;
  logic       [     HIT_ROW_W-1:0]                                 copy_beat_q;
  logic                                                            copy_write;
  logic       [        SLOT_W-1:0]                                 copy_slot;
  logic       [     HIT_ROW_W-1:0]                                 copy_beat;
  logic       [         LANES-1:0][  BEAT_BITS-1:0]                copy_data;
  logic                                                            entry_copy;

  // Segment RAM writers
  logic                                                            seg_burst_q;
  logic       [        SLOT_W-1:0]                                 seg_slot_q;
  logic       [       BURST_W-1:0]                                 seg_row_q;
  logic                                                            list_burst_q;
  logic       [        SLOT_W-1:0]                                 list_slot_q;
  logic       [       BURST_W-1:0]                                 list_row_q;
  logic                                                            status_pending_q;
  logic       [        SLOT_W-1:0]                                 status_slot_q;
  logic       [  STATUS_BEATS-1:0][  BEAT_BITS-1:0]                status_q;
  logic                                                            halo_pending_q;
  logic       [        SLOT_W-1:0]                                 halo_slot_q;
  logic       [     SEG_WORDS-1:0][     WORD_W-1:0]                halo_row;
  logic                                                            cluster_burst_q;
  logic       [        SLOT_W-1:0]                                 cluster_slot_q;
  logic       [       BURST_W-1:0]                                 cluster_row_q;
  cluster_t   [      CLUSTERS-1:0]                                 cluster_q;
  logic                                                            cluster_present_q;
  logic                                                            cluster_capture;
  logic                                                            cluster_write;
  logic       [     SEG_WORDS-1:0][     WORD_W-1:0]                cluster_row;

  // Bus reads
  bus_state_e                                                      bus_state_q;
  spy_ram_e                                                        bus_ram_q;
  logic       [    HIT_WORD_W-1:0]                                 bus_word_q;
  cfg_rsp_t                                                        rsp_q;
  logic                                                            hit_bus_start;
  logic                                                            seg_bus_start;
  logic                                                            entry_bus_start;
  logic                                                            bus_start;
  spy_ram_e                                                        bus_ram;
  logic       [    HIT_WORD_W-1:0]                                 bus_word;
  logic       [     HIT_ROW_W-1:0]                                 bus_hit_row;
  logic       [    HIT_WORD_W-1:0]                                 bus_hit_word;
  logic       [     SEG_ROW_W-1:0]                                 bus_seg_row;
  logic       [    SEG_WORD_W-1:0]                                 bus_seg_word;
  logic                                                            sec_q;
  logic                                                            ded_q;
  logic                                                            log_valid_q;
  log_entry_t                                                      log_q;

  // RAM ports
  logic                                                            hit_req;
  logic                                                            hit_we;
  logic       [    HIT_ADDR_W-1:0]                                 hit_addr;
  logic       [     HIT_WORDS-1:0][     WORD_W-1:0]                hit_wdata;
  logic       [     HIT_WORDS-1:0][WORD_CODE_W-1:0]                hit_wcode;
  logic       [     HIT_WORDS-1:0][WORD_CODE_W-1:0]                hit_rcode;
  logic                                                            seg_req;
  logic                                                            seg_we;
  logic       [    SEG_ADDR_W-1:0]                                 seg_addr;
  logic       [     SEG_WORDS-1:0][     WORD_W-1:0]                seg_wdata;
  rseg_t                                                           list_entry;
  logic       [    2**BURST_W-1:0][  SEG_WORDS-1:0][   WORD_W-1:0] list_rows;
  logic       [    2**BURST_W-1:0][  SEG_WORDS-1:0][   WORD_W-1:0] bitmap_rows;
  logic       [  2**HIT_ROW_W-1:0][      LANES-1:0][BEAT_BITS-1:0] hit_rows;
  logic       [ 2**HIT_WORD_W-1:0][WORD_CODE_W-1:0]                hit_rcode_padded;
  logic       [     SEG_WORDS-1:0][WORD_CODE_W-1:0]                seg_wcode;
  logic       [     SEG_WORDS-1:0][WORD_CODE_W-1:0]                seg_rcode;
  logic                                                            entry_req;
  logic                                                            entry_we;
  logic       [  ENTRY_ADDR_W-1:0]                                 entry_addr;
  logic       [   ENTRY_WORDS-1:0][     WORD_W-1:0]                entry_wdata;
  logic       [   ENTRY_WORDS-1:0][WORD_CODE_W-1:0]                entry_wcode;
  logic       [   ENTRY_WORDS-1:0][WORD_CODE_W-1:0]                entry_rcode;
  logic       [2**ENTRY_ROW_W-1:0][ENTRY_WORDS-1:0][   WORD_W-1:0] entry_rows;
  logic       [ 2**HIT_WORD_W-1:0][WORD_CODE_W-1:0]                entry_rcode_padded;
  logic       [   WORD_CODE_W-1:0]                                 read_code;
  logic       [        WORD_W-1:0]                                 read_data;
  logic                                                            read_single;
  logic                                                            read_double;

  // Commands and SPY_TRIGGER reach a frame at its close, delayed as the aligner delays the
  // registers, so one answered after a close never reaches that frame. The aligner hands a queued
  // window over only after the previous release, so the commands of its close wait in the queued
  // registers until then, and every hand-over pairs with the next release. Each frame carries its
  // trigger and marks, and its summary judges it under the arming of its close. The summaries
  // trail the closes by several frames, so frame_armed_q is the arming as frames see it, while
  // armed_q is what STATUS shows. An arm of an idle or frozen buffer shows at once, since the
  // earlier frames cannot freeze it without a command of their own.
  assign wake = (arm_i || request_i) && !(armed_q && !freeze);

  // Take the commands of the frame handed over, closed now or queued
  assign closed_arm = close_i ? arm_wait_q : queued_arm_q;
  assign closed_request = close_i ? request_wait_q : queued_request_q;
  assign closed_trigger = close_i ? trigger_wait_q : queued_trigger_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_pipe_q <= '0;
      request_pipe_q <= '0;
      trigger_pipe_q <= '0;
      arm_wait_q <= 1'b0;
      request_wait_q <= 1'b0;
      trigger_wait_q <= '0;
      queued_q <= 1'b0;
      queued_arm_q <= 1'b0;
      queued_request_q <= 1'b0;
      queued_trigger_q <= '0;
      arm_due_q <= 1'b0;
      request_due_q <= 1'b0;
      trigger_due_q <= '0;
    end else begin
      arm_pipe_q <= {arm_pipe_q[COMMAND_DELAY-2:0], arm_i};
      request_pipe_q <= {request_pipe_q[COMMAND_DELAY-2:0], request_i};
      trigger_pipe_q <= {trigger_pipe_q[COMMAND_DELAY-2:0], trigger_i};

      // Wait for the next close
      arm_wait_q <= arm_pipe_q[COMMAND_DELAY-1] || (arm_wait_q && !close_i);
      if (arm_pipe_q[COMMAND_DELAY-1]) begin
        request_wait_q <= request_pipe_q[COMMAND_DELAY-1];
      end else begin
        request_wait_q <= request_pipe_q[COMMAND_DELAY-1] || (request_wait_q && !close_i);
      end
      trigger_wait_q <= trigger_pipe_q[COMMAND_DELAY-1];

      // Keep the commands of a close whose window is queued until its hand-over
      if (close_i && !handover_i) begin
        queued_q <= 1'b1;
        queued_arm_q <= arm_wait_q;
        queued_request_q <= request_wait_q;
        queued_trigger_q <= trigger_wait_q;
      end else if (handover_i) begin
        queued_q <= 1'b0;
        queued_arm_q <= 1'b0;
        queued_request_q <= 1'b0;
        queued_trigger_q <= '0;
      end

      // Hand an arm to the next released frame and a request to the next captured one
      if (handover_i) begin
        arm_due_q <= closed_arm || arm_due_q;
        request_due_q <= closed_request || (request_due_q && !closed_arm);
        trigger_due_q <= closed_trigger;
      end else begin
        if (release_i) begin
          arm_due_q <= 1'b0;
        end
        if (capture) begin
          request_due_q <= 1'b0;
        end
      end
    end
  end

  // Capture every frame that an earlier frame's arming or its own command may still freeze,
  // and only once every store is initialized, so an armed buffer stays armed
  assign capture = release_i && init_done_q && tables_ready_i &&
      (frame_armed_q || rearmed_q != '0 || arm_due_q || request_due_q);

  // Judge each frame at its summary, after the commands that reached its close
  assign summary_arms = summary_valid_i && (rearmed_q[summary_slot_i] ||
      requested_q[summary_slot_i]);
  assign summary_armed = frame_armed_q || summary_arms;
  assign freeze = summary_valid_i && summary_armed && captured_q[summary_slot_i] &&
      (requested_q[summary_slot_i] || (summary_i & trigger_q[summary_slot_i]) != '0);

  // A capture can reach the frozen slot only while a command is on its way to unfreeze it, so
  // give the frozen capture up at once rather than let the windows read a mix of two frames
  assign overwrite = capture && frozen_q && release_ctl_i.slot == frozen_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      frozen_q <= 1'b0;
      freeze_q <= 1'b0;
      frame_armed_q <= 1'b0;
      captured_q <= '0;
      requested_q <= '0;
      rearmed_q <= '0;
      trigger_q <= '0;
      frozen_slot_q <= '0;
      frame_q <= '0;
    end else begin
      freeze_q <= freeze;

      // Retire the marks of a judged frame
      if (summary_valid_i) begin
        rearmed_q[summary_slot_i] <= 1'b0;
        frame_armed_q <= summary_armed && !freeze;
      end

      // Mark each released frame
      if (release_i) begin
        captured_q[release_ctl_i.slot]  <= capture;
        requested_q[release_ctl_i.slot] <= capture && request_due_q;
        rearmed_q[release_ctl_i.slot]   <= arm_due_q;
        trigger_q[release_ctl_i.slot]   <= trigger_due_q;
      end

      // Arm at a frame that an arm or a request reached
      if (summary_arms || overwrite) begin
        armed_q  <= 1'b1;
        frozen_q <= 1'b0;
      end

      if (freeze) begin
        armed_q <= 1'b0;
        frozen_q <= 1'b1;
        frozen_slot_q <= summary_slot_i;
        frame_q <= summary_frame_i;
      end

      // Show the arm of an idle or frozen buffer at once
      if (wake) begin
        armed_q  <= 1'b1;
        frozen_q <= 1'b0;
      end
    end
  end

  // Track the frames released and not yet judged. A frame's summary comes at most 153 cycles after
  // its release and its slot's next release at least 192 cycles after, so the marks and the copies
  // of a slot are still its frame's when the frame is judged.
  logic [SLOTS-1:0] unjudged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unjudged_q <= '0;
    end else begin
      if (summary_valid_i) begin
        unjudged_q[summary_slot_i] <= 1'b0;
      end
      if (release_i) begin
        unjudged_q[release_ctl_i.slot] <= 1'b1;
      end
    end
  end

  // Track the written cluster rows and lay out the copy's row, for the checks
  logic [SLOTS-1:0] clusters_written_q;
  cluster_t [CLUSTER_ROWS-1:0][CLUSTERS_PER_ROW-1:0] copy_clusters;
  logic [SEG_WORDS-1:0][WORD_W-1:0] copy_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clusters_written_q <= '0;
    end else begin
      if (cluster_write && 32'(cluster_row_q) == CLUSTER_ROWS) begin
        clusters_written_q[cluster_slot_q] <= 1'b1;
      end
      if (release_i) begin
        clusters_written_q[release_ctl_i.slot] <= 1'b0;
      end
    end
  end

  assign copy_clusters = clusters_i.present ? clusters_i.clusters : '0;

  always_comb begin
    copy_row = '0;
    if (32'(cluster_row_q) < CLUSTER_ROWS) begin
      for (int place = 0; place < CLUSTERS_PER_ROW; place++) begin
        copy_row[2*place] = {
          copy_clusters[cluster_row_q[CLUSTER_ROW_W-1:0]][place].azimuth,
          copy_clusters[cluster_row_q[CLUSTER_ROW_W-1:0]][place].polar
        };
        copy_row[2*place+1] = {
          copy_clusters[cluster_row_q[CLUSTER_ROW_W-1:0]][place].valid,
          (WORD_W - 1 - ENERGY_W)'(0),
          copy_clusters[cluster_row_q[CLUSTER_ROW_W-1:0]][place].energy
        };
      end
    end else begin
      copy_row[0] = WORD_W'(clusters_i.present);
    end
  end

  // Clear the RAMs after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_row_q  <= init_row_q + 1'b1;
      init_done_q <= 32'(init_row_q) == INIT_ROWS - 1;
    end
  end

  // Start the copy one cycle after the release, when the hit window hands on the raw frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_start_q <= 1'b0;
      copy_start_slot_q <= '0;
    end else begin
      copy_start_q <= capture;
      if (release_i) begin
        copy_start_slot_q <= release_ctl_i.slot;
      end
    end
  end

  // Copy the raw frame, one hit beat of every lane per cycle
  assign copy_write = copy_start_q || copy_q;
  assign copy_slot  = copy_start_q ? copy_start_slot_q : copy_slot_q;
  assign copy_beat  = copy_start_q ? '0 : copy_beat_q;

  always_comb begin
    for (int beat = 0; beat < 2 ** HIT_ROW_W; beat++) begin
      hit_rows[beat] = '0;
      if (beat < HIT_BEATS) begin
        for (int lane = 0; lane < LANES; lane++) begin
          hit_rows[beat][lane] =
              raw_i[lane][beat/BEATS_PER_LAYER][(beat%BEATS_PER_LAYER)*BEAT_BITS+:BEAT_BITS];
        end
      end
    end
  end

  assign copy_data  = hit_rows[copy_beat];

  // Copy the entry lists in step, one lane per cycle, so a frozen frame's entries are its own
  assign entry_copy = copy_write && 32'(copy_beat) < LANES;

  always_comb begin
    entry_rows = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      entry_rows[lane] = entries_i[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= 1'b0;
      copy_slot_q <= '0;
      copy_beat_q <= '0;
    end else if (copy_write) begin
      copy_q <= 32'(copy_beat) != HIT_BEATS - 1;
      copy_slot_q <= copy_slot;
      copy_beat_q <= copy_beat + 1'b1;
    end
  end

  // Queue the segment, list and status writes of captured frames
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_burst_q <= 1'b0;
      seg_slot_q <= '0;
      seg_row_q <= '0;
      list_burst_q <= 1'b0;
      list_slot_q <= '0;
      list_row_q <= '0;
      status_pending_q <= 1'b0;
      status_slot_q <= '0;
      status_q <= '0;
      halo_pending_q <= 1'b0;
      halo_slot_q <= '0;
      cluster_burst_q <= 1'b0;
      cluster_slot_q <= '0;
      cluster_row_q <= '0;
    end else begin
      if (cluster_write) begin
        cluster_row_q   <= cluster_row_q + 1'b1;
        cluster_burst_q <= 32'(cluster_row_q) != CLUSTER_ROWS;
      end
      if (cluster_capture) begin
        cluster_burst_q <= 1'b1;
        cluster_slot_q  <= clusters_ctl_i.slot;
        cluster_row_q   <= '0;
      end

      if (halo_pending_q && !status_pending_q && !list_burst_q && !seg_burst_q) begin
        halo_pending_q <= 1'b0;
      end
      if (halo_valid_i && captured_q[halo_ctl_i.slot]) begin
        halo_pending_q <= 1'b1;
        halo_slot_q <= halo_ctl_i.slot;
      end

      if (status_pending_q) begin
        status_pending_q <= 1'b0;
      end
      if (summary_valid_i && captured_q[summary_slot_i]) begin
        status_pending_q <= 1'b1;
        status_slot_q <= summary_slot_i;
        status_q <= status_i;
      end

      if (list_burst_q && !status_pending_q) begin
        list_row_q   <= list_row_q + 1'b1;
        list_burst_q <= 32'(list_row_q) != LIST_ROWS - 1;
      end
      if (list_done_i && captured_q[list_ctl_i.slot]) begin
        list_burst_q <= 1'b1;
        list_slot_q  <= list_ctl_i.slot;
        list_row_q   <= '0;
      end

      if (seg_burst_q && !status_pending_q && !list_burst_q) begin
        seg_row_q   <= seg_row_q + 1'b1;
        seg_burst_q <= 32'(seg_row_q) != SUPERLAYERS - 1;
      end
      if (seg_done_i && captured_q[seg_ctl_i.slot]) begin
        seg_burst_q <= 1'b1;
        seg_slot_q  <= seg_ctl_i.slot;
        seg_row_q   <= '0;
      end
    end
  end

  // Lay out the list and bitmap rows
  always_comb begin
    list_rows   = '0;
    bitmap_rows = '0;
    for (int row = 0; row < LIST_ROWS; row++) begin
      for (int slot = 0; slot < ENTRIES_PER_ROW; slot++) begin
        list_entry = list_i[row/2][ENTRIES_PER_ROW*(row%2)+slot];
        list_rows[row][2*slot] = list_entry[WORD_W-1:0];
        list_rows[row][2*slot+1] = WORD_W'(list_entry[$bits(rseg_t)-1:WORD_W]);
      end
    end
    for (int row = 0; row < SUPERLAYERS; row++) begin
      bitmap_rows[row][SEGMENT_WORDS-1:0] = seg_i[row];
    end
  end

  // Lay out the halo row, the band vector kept only for a present halo. The receive ports hold the
  // halos until the next frame's, which comes after every queued write is done.
  always_comb begin
    halo_row = '0;
    for (int edge_index = 0; edge_index < EDGES; edge_index++) begin
      if (halo_i[edge_index].present) begin
        halo_row[SPY_HALO_WORDS*edge_index+:HALO_BAND_WORDS] = halo_i[edge_index].band;
      end
      halo_row[SPY_HALO_WORDS*edge_index+HALO_BAND_WORDS] = WORD_W'({
        halo_i[edge_index].cause, halo_i[edge_index].complete, halo_i[edge_index].present
      });
    end
  end

  // Keep the clusters of a captured frame until their rows are written, zero when absent, and hand
  // the rows over four clusters at a time. The deadline copy is strobed for one cycle and changes
  // at the next deadline.
  assign cluster_capture = clusters_valid_i && captured_q[clusters_ctl_i.slot];
  assign cluster_write = cluster_burst_q && !status_pending_q && !list_burst_q && !seg_burst_q &&
      !halo_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cluster_present_q <= 1'b0;
    end else if (cluster_capture) begin
      cluster_present_q <= clusters_i.present;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cluster_capture) begin
      cluster_q <= clusters_i.present ? clusters_i.clusters : '0;
    end else if (cluster_write) begin
      cluster_q <= cluster_q >> (CLUSTERS_PER_ROW * $bits(cluster_t));
    end
  end

  // Lay out a cluster row as cluster beats, bits 62:48 zero, or the state row last
  always_comb begin
    cluster_row = '0;
    if (32'(cluster_row_q) < CLUSTER_ROWS) begin
      for (int place = 0; place < CLUSTERS_PER_ROW; place++) begin
        cluster_row[2*place] = {cluster_q[place].azimuth, cluster_q[place].polar};
        cluster_row[2*place+1] = {
          cluster_q[place].valid, (WORD_W - 1 - ENERGY_W)'(0), cluster_q[place].energy
        };
      end
    end else begin
      cluster_row[0] = WORD_W'(cluster_present_q);
    end
  end

  // Decode the bus address
  always_comb begin
    case (cfg_req_i.addr[14:12])
      SPY_HITS_BASE[14:12]: bus_ram = SPY_RAM_HITS;
      SPY_ENTRIES_BASE[14:12]: bus_ram = SPY_RAM_ENTRIES;
      default: bus_ram = SPY_RAM_SEGMENTS;
    endcase
  end

  assign bus_hit_row  = cfg_req_i.addr[6+:HIT_ROW_W];
  assign bus_hit_word = {cfg_req_i.addr[5:3], cfg_req_i.addr[2]};

  always_comb begin
    bus_seg_row  = '0;
    bus_seg_word = '0;
    case (cfg_req_i.addr[14:12])
      SPY_SEGMENTS_BASE[14:12]: begin
        bus_seg_row  = SEG_ROW_W'(cfg_req_i.addr[8:6]);
        bus_seg_word = cfg_req_i.addr[4:2];
      end
      SPY_HALOS_BASE[14:12]: begin
        bus_seg_row  = SEG_ROW_W'(HALO_ROW);
        bus_seg_word = cfg_req_i.addr[4:2];
      end
      SPY_CLUSTERS_BASE[14:12]: begin
        bus_seg_row = cfg_req_i.addr[7] ? SEG_ROW_W'(CLUSTER_STATE_ROW) :
            SEG_ROW_W'(CLUSTER_ROW + 32'(cfg_req_i.addr[6:5]));
        bus_seg_word = cfg_req_i.addr[4:2];
      end
      SPY_LISTS_BASE[14:12]: begin
        bus_seg_row  = SEG_ROW_W'(LIST_ROW + 2 * 32'(cfg_req_i.addr[7:6]) + 32'(cfg_req_i.addr[5]));
        bus_seg_word = {cfg_req_i.addr[4:3], cfg_req_i.addr[2]};
      end
      default: begin
        bus_seg_row  = SEG_ROW_W'(STATUS_ROW);
        bus_seg_word = SEG_WORD_W'(cfg_req_i.addr[3:2]);
      end
    endcase
  end

  // Hit RAM port: initialization, then the copy, then bus reads
  always_comb begin
    hit_req = 1'b0;
    hit_we = 1'b0;
    hit_addr = '0;
    hit_wdata = '0;
    hit_bus_start = 1'b0;
    if (!init_done_q) begin
      hit_req  = 32'(init_row_q) < HIT_ROWS;
      hit_we   = 1'b1;
      hit_addr = HIT_ADDR_W'(init_row_q);
    end else if (copy_write) begin
      hit_req   = 1'b1;
      hit_we    = 1'b1;
      hit_addr  = {copy_slot, copy_beat};
      hit_wdata = copy_data;
    end else if (bus_state_q == BUS_IDLE && cfg_req_i.valid && frozen_q && !cfg_req_i.write &&
                 bus_ram == SPY_RAM_HITS) begin
      hit_req = 1'b1;
      hit_addr = {frozen_slot_q, bus_hit_row};
      hit_bus_start = 1'b1;
    end
  end

  // Segment RAM port: initialization, status, lists, bitmaps, halos, clusters, then bus reads
  always_comb begin
    seg_req = 1'b0;
    seg_we = 1'b0;
    seg_addr = '0;
    seg_wdata = '0;
    seg_bus_start = 1'b0;
    if (!init_done_q) begin
      seg_req  = 32'(init_row_q) < SEG_ROWS;
      seg_we   = 1'b1;
      seg_addr = SEG_ADDR_W'(init_row_q);
    end else if (status_pending_q) begin
      seg_req  = 1'b1;
      seg_we   = 1'b1;
      seg_addr = {status_slot_q, SEG_ROW_W'(STATUS_ROW)};
      for (int beat = 0; beat < STATUS_BEATS; beat++) begin
        seg_wdata[2*beat]   = status_q[beat][WORD_W-1:0];
        seg_wdata[2*beat+1] = status_q[beat][BEAT_BITS-1:WORD_W];
      end
    end else if (list_burst_q) begin
      seg_req = 1'b1;
      seg_we = 1'b1;
      seg_addr = {list_slot_q, SEG_ROW_W'(LIST_ROW + 32'(list_row_q))};
      seg_wdata = list_rows[list_row_q];
    end else if (seg_burst_q) begin
      seg_req   = 1'b1;
      seg_we    = 1'b1;
      seg_addr  = {seg_slot_q, SEG_ROW_W'(seg_row_q)};
      seg_wdata = bitmap_rows[seg_row_q];
    end else if (halo_pending_q) begin
      seg_req   = 1'b1;
      seg_we    = 1'b1;
      seg_addr  = {halo_slot_q, SEG_ROW_W'(HALO_ROW)};
      seg_wdata = halo_row;
    end else if (cluster_burst_q) begin
      seg_req   = 1'b1;
      seg_we    = 1'b1;
      seg_addr  = {cluster_slot_q, SEG_ROW_W'(CLUSTER_ROW + 32'(cluster_row_q))};
      seg_wdata = cluster_row;
    end else if (bus_state_q == BUS_IDLE && cfg_req_i.valid && frozen_q && !cfg_req_i.write &&
                 bus_ram == SPY_RAM_SEGMENTS) begin
      seg_req = 1'b1;
      seg_addr = {frozen_slot_q, bus_seg_row};
      seg_bus_start = 1'b1;
    end
  end

  // Entry RAM port: initialization, the copy, then bus reads
  always_comb begin
    entry_req = 1'b0;
    entry_we = 1'b0;
    entry_addr = '0;
    entry_wdata = '0;
    entry_bus_start = 1'b0;
    if (!init_done_q) begin
      entry_req  = 32'(init_row_q) < ENTRY_ROWS;
      entry_we   = 1'b1;
      entry_addr = ENTRY_ADDR_W'(init_row_q);
    end else if (entry_copy) begin
      entry_req   = 1'b1;
      entry_we    = 1'b1;
      entry_addr  = {copy_slot, copy_beat[ENTRY_ROW_W-1:0]};
      entry_wdata = entry_rows[copy_beat[ENTRY_ROW_W-1:0]];
    end else if (bus_state_q == BUS_IDLE && cfg_req_i.valid && frozen_q && !cfg_req_i.write &&
                 bus_ram == SPY_RAM_ENTRIES) begin
      entry_req = 1'b1;
      entry_addr = {frozen_slot_q, cfg_req_i.addr[6+:ENTRY_ROW_W]};
      entry_bus_start = 1'b1;
    end
  end

  assign bus_start = hit_bus_start || seg_bus_start || entry_bus_start;

  always_comb begin
    case (bus_ram)
      SPY_RAM_HITS: bus_word = bus_hit_word;
      SPY_RAM_ENTRIES: bus_word = HIT_WORD_W'(cfg_req_i.addr[2+:ENTRY_WORD_W]);
      default: bus_word = HIT_WORD_W'(bus_seg_word);
    endcase
  end

  // Encode every written word
  for (genvar word = 0; word < HIT_WORDS; word++) begin : g_hit_encode
    logic [CHECK_W-1:0] check;

    fsy_secded_enc #(
        .DATA_W(WORD_W)
    ) u_encoder (
        .data_i (hit_wdata[word]),
        .check_o(check)
    );

    assign hit_wcode[word] = {check, hit_wdata[word]};
  end

  for (genvar word = 0; word < SEG_WORDS; word++) begin : g_seg_encode
    logic [CHECK_W-1:0] check;

    fsy_secded_enc #(
        .DATA_W(WORD_W)
    ) u_encoder (
        .data_i (seg_wdata[word]),
        .check_o(check)
    );

    assign seg_wcode[word] = {check, seg_wdata[word]};
  end

  for (genvar word = 0; word < ENTRY_WORDS; word++) begin : g_entry_encode
    logic [CHECK_W-1:0] check;

    fsy_secded_enc #(
        .DATA_W(WORD_W)
    ) u_encoder (
        .data_i (entry_wdata[word]),
        .check_o(check)
    );

    assign entry_wcode[word] = {check, entry_wdata[word]};
  end

  // RAMs
  fsy_sp_ram #(
      .DEPTH(HIT_ROWS),
      .WIDTH(HIT_WORDS * WORD_CODE_W)
  ) u_hit_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (hit_req),
      .we_i   (hit_we),
      .addr_i (hit_addr),
      .wdata_i(hit_wcode),
      .rdata_o(hit_rcode)
  );

  fsy_sp_ram #(
      .DEPTH(SEG_ROWS),
      .WIDTH(SEG_WORDS * WORD_CODE_W)
  ) u_seg_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (seg_req),
      .we_i   (seg_we),
      .addr_i (seg_addr),
      .wdata_i(seg_wcode),
      .rdata_o(seg_rcode)
  );

  fsy_sp_ram #(
      .DEPTH(ENTRY_ROWS),
      .WIDTH(ENTRY_WORDS * WORD_CODE_W)
  ) u_entry_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (entry_req),
      .we_i   (entry_we),
      .addr_i (entry_addr),
      .wdata_i(entry_wcode),
      .rdata_o(entry_rcode)
  );

  // Select and check the word read
  always_comb begin
    hit_rcode_padded = '0;
    hit_rcode_padded[HIT_WORDS-1:0] = hit_rcode;
    entry_rcode_padded = '0;
    entry_rcode_padded[ENTRY_WORDS-1:0] = entry_rcode;
  end

  always_comb begin
    case (bus_ram_q)
      SPY_RAM_HITS: read_code = hit_rcode_padded[bus_word_q];
      SPY_RAM_ENTRIES: read_code = entry_rcode_padded[bus_word_q];
      default: read_code = seg_rcode[SEG_WORD_W'(bus_word_q)];
    endcase
  end

  fsy_secded_dec #(
      .DATA_W(WORD_W)
  ) u_decoder (
      .data_i  (read_code[WORD_W-1:0]),
      .check_i (read_code[WORD_CODE_W-1:WORD_W]),
      .data_o  (read_data),
      .single_o(read_single),
      .double_o(read_double)
  );

  // Serve the spy windows: zero while nothing is frozen, writes refused
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_state_q <= BUS_IDLE;
      bus_ram_q <= SPY_RAM_HITS;
      bus_word_q <= '0;
      rsp_q <= '0;
      sec_q <= 1'b0;
      ded_q <= 1'b0;
      log_valid_q <= 1'b0;
      log_q <= '0;
    end else begin
      rsp_q.ready <= 1'b0;
      sec_q <= 1'b0;
      ded_q <= 1'b0;
      log_valid_q <= 1'b0;
      case (bus_state_q)
        BUS_IDLE: begin
          if (bus_start) begin
            bus_state_q <= BUS_READ;
            bus_ram_q   <= bus_ram;
            bus_word_q  <= bus_word;
          end else if (cfg_req_i.valid && (cfg_req_i.write || !frozen_q)) begin
            bus_state_q <= BUS_DONE;
            rsp_q.ready <= 1'b1;
            rsp_q.error <= cfg_req_i.write;
            rsp_q.rdata <= '0;
          end
        end
        BUS_READ: begin
          bus_state_q <= BUS_DONE;
          rsp_q.ready <= 1'b1;
          rsp_q.error <= 1'b0;
          rsp_q.rdata <= read_data;
          sec_q <= read_single;
          ded_q <= read_double;
          log_valid_q <= read_double;
          log_q.kind <= LOG_SPY;
          log_q.summary <= LOG_DOUBLE;
          log_q.word <= 32'(cfg_req_i.addr);
        end
        default: bus_state_q <= BUS_IDLE;
      endcase
    end
  end

  // Outputs
  assign cfg_rsp_o = rsp_q;
  assign init_done_o = init_done_q;
  assign armed_o = armed_q;
  assign frozen_o = frozen_q;
  assign freeze_o = freeze_q;
  assign frame_o = frame_q;
  assign sec_o = sec_q;
  assign ded_o = ded_q;
  assign log_valid_o = log_valid_q;
  assign log_o = log_q;

  // Unused inputs
  logic [5*$bits(frame_ctl_t)-1:0] unused_ctl;
  logic unused_cluster_state;
  assign unused_ctl = {release_ctl_i, seg_ctl_i, list_ctl_i, halo_ctl_i, clusters_ctl_i};
  assign unused_cluster_state = ^{clusters_i.cfg, clusters_i.cause, clusters_i.count,
                                  clusters_i.qualify};

  `FSY_ASSERT(CopyInTime, copy_start_q |-> !copy_q, clk_i, rst_ni)
  `FSY_ASSERT(CopyAfterInit, copy_write |-> init_done_q, clk_i, rst_ni)
  `FSY_ASSERT(
      EntriesWithHits,
      entry_copy |-> hit_req && hit_we && hit_addr[HIT_ROW_W+:SLOT_W] == entry_addr[ENTRY_ROW_W+:SLOT_W],
      clk_i, rst_ni)
  `FSY_ASSERT(CaptureAfterInit, captured_q != '0 |-> init_done_q, clk_i, rst_ni)
  `FSY_ASSERT(BurstsInTime, seg_done_i |-> !seg_burst_q, clk_i, rst_ni)
  `FSY_ASSERT(ListsInTime, list_done_i |-> !list_burst_q, clk_i, rst_ni)
  `FSY_ASSERT(StatusInTime, summary_valid_i |-> !status_pending_q, clk_i, rst_ni)
  `FSY_ASSERT(HaloInTime, halo_valid_i |-> !halo_pending_q, clk_i, rst_ni)
  `FSY_ASSERT(ClustersInTime, clusters_valid_i |-> !cluster_burst_q, clk_i, rst_ni)
  `FSY_ASSERT(ClustersBeforeSummary, clusters_valid_i |-> unjudged_q[clusters_ctl_i.slot], clk_i,
              rst_ni)
  `FSY_ASSERT(ClustersOfCopy, cluster_capture |=> cluster_present_q == $past(clusters_i.present)
                              && cluster_q == $past(copy_clusters), clk_i, rst_ni)
  `FSY_ASSERT(ClusterRowsOfCopy,
              cluster_write && clusters_ctl_i.slot == cluster_slot_q |-> seg_wdata == copy_row,
              clk_i, rst_ni)
  `FSY_ASSERT(ClusterRowsBeforeSummary,
              summary_valid_i && captured_q[summary_slot_i] |-> clusters_written_q[summary_slot_i],
              clk_i, rst_ni)
  `FSY_ASSERT(RequestHeld, bus_state_q == BUS_READ |-> cfg_req_i.valid && $stable(cfg_req_i),
              clk_i, rst_ni)
  `FSY_ASSERT(FrozenNotArmed, frozen_q |-> !armed_q, clk_i, rst_ni)
  `FSY_ASSERT(FrozenFramesUnarmed, frozen_q |-> !frame_armed_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(RequestNotCaptured, (requested_q & ~captured_q) != '0, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(FrozenCopyOverwritten, frozen_q && copy_q && copy_slot_q == frozen_slot_q,
                    clk_i, rst_ni)
  `FSY_ASSERT_NEVER(FrozenSegmentsOverwritten,
                    frozen_q && seg_burst_q && seg_slot_q == frozen_slot_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(FrozenListsOverwritten,
                    frozen_q && list_burst_q && list_slot_q == frozen_slot_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(FrozenHaloOverwritten,
                    frozen_q && halo_pending_q && halo_slot_q == frozen_slot_q, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(FrozenClustersOverwritten,
                    frozen_q && cluster_burst_q && cluster_slot_q == frozen_slot_q, clk_i, rst_ni)
  `FSY_ASSERT(SlotJudged, release_i |-> !unjudged_q[release_ctl_i.slot], clk_i, rst_ni)
  `FSY_ASSERT(SummaryReleased, summary_valid_i |-> unjudged_q[summary_slot_i], clk_i, rst_ni)
  `FSY_ASSERT_NEVER(HandoverAtRelease, handover_i && release_i, clk_i, rst_ni)
  `FSY_ASSERT(HandoverAfterClose, handover_i |-> close_i || queued_q, clk_i, rst_ni)
  `FSY_ASSERT(OneQueuedClose, close_i |-> !queued_q, clk_i, rst_ni)
  `FSY_ASSERT(QueuedCommandsEmpty,
              !queued_q |-> !queued_arm_q && !queued_request_q && queued_trigger_q == '0, clk_i,
              rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {cfg_rsp_o.ready, init_done_o, armed_o, frozen_o, freeze_o},
                    clk_i, rst_ni)

endmodule
