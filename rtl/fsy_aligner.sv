// Sector frame aligner

`include "fsy_assert.svh"

module fsy_aligner
  import fsy_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic        [TIME_W-1:0]                   now_i,
    input  lane_write_t [ LANES-1:0]                   lane_write_i,
    input  lane_event_t [ LANES-1:0]                   lane_event_i,
    input  lane_state_t [ LANES-1:0]                   lane_state_i,
    output logic        [ LANES-1:0][LANE_BUFFERS-1:0] buffer_taken_o,
    output logic        [ LANES-1:0][LANE_BUFFERS-1:0] buffer_free_o,
    input  cfg_t                                       cfg_i,
    input  calo_cfg_t                                  calo_cfg_i,
    input  logic                                       table_bank_i,
    input  logic                                       mask_bank_i,
    output logic                                       close_o,
    output logic                                       handover_o,
    output logic                                       release_o,
    output frame_ctl_t                                 ctl_o,
    output calo_cfg_t                                  calo_cfg_o,
    output frame_info_t                                info_o,
    output sl_plane_t   [ LANES-1:0]                   raw_o,
    output entry_list_t [ LANES-1:0]                   entries_o,
    output logic        [ LANES-1:0]                   late_o,
    output logic        [ LANES-1:0]                   skewed_o,
    output logic        [ LANES-1:0]                   misaligned_o,
    output logic                                       discarded_o
);

  // The aligner sees each lane event one cycle after the receiver formed it and decides on the
  // held completions of the cycle before, so every decision carries the same two-cycle offset
  // from the completion cycle. The register values and the banks are delayed to match that offset
  // and a few cycles more, so a write or a swap answered after the close never reaches the frame.
  // The bank inputs change only when a swap is written, and the register file completes a swap on
  // the release that carries the shadow bank, so a bank sampled at the close still holds at the
  // release.
  //
  // A window that closes while the previous frame is still in the decision or waits for its
  // release is queued. Its completions stay at the head of the held completions, and the receiver
  // is told of the take, only when the previous frame has left, because a receiver keeps one taken
  // buffer awaiting release. The next window opens only after that hand-over. close_o pulses at
  // every close and handover_o at every hand-over, so the spy can judge commands at the close and
  // pair each hand-over with the next release.

  localparam int unsigned BUFFERS = LANE_BUFFERS;
  localparam int unsigned LANE_COUNT_W = 3;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned SINCE_W = 5;
  localparam int unsigned BACKLOG_W = 2;
  localparam int unsigned CFG_DELAY = 4;
  localparam int unsigned DECIDE_DELAY = 4;
  localparam int unsigned HELD_AGE_LIMIT = 1024;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  typedef enum logic {
    WINDOW_IDLE,
    WINDOW_OPEN
  } window_e;

  function automatic logic [LANE_COUNT_W-1:0] count_ones(input logic [LANES-1:0] bits);
    logic [LANE_COUNT_W-1:0] count;
    count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count += LANE_COUNT_W'(bits[lane]);
    end
    return count;
  endfunction

  // Held completions, oldest at the head
  lane_event_t [       LANES-1:0]                    head_d;
  lane_event_t [       LANES-1:0]                    head_q;
  lane_event_t [       LANES-1:0]                    tail_d;
  lane_event_t [       LANES-1:0]                    tail_q;
  logic        [       LANES-1:0]                    head_valid_d;
  logic        [       LANES-1:0]                    head_valid_q;
  logic        [       LANES-1:0]                    tail_valid_d;
  logic        [       LANES-1:0]                    tail_valid_q;

  // Lane status
  logic        [       LANES-1:0]                    locked_q;
  logic        [       LANES-1:0]                    late_d;
  logic        [       LANES-1:0]                    late_q;
  logic        [       LANES-1:0]                    pending_valid_d;
  logic        [       LANES-1:0]                    pending_valid_q;
  lane_code_e  [       LANES-1:0]                    pending_code_d;
  lane_code_e  [       LANES-1:0]                    pending_code_q;

  // Window
  window_e                                           window_d;
  window_e                                           window_q;
  logic        [       AGE_W-1:0]                    age_d;
  logic        [       AGE_W-1:0]                    age_q;
  logic        [       LANES-1:0]                    waited_q;
  logic        [       LANES-1:0]                    open_held_q;
  logic        [LANE_COUNT_W-1:0]                    rank_q;
  logic        [       LANES-1:0]                    held;
  logic        [       LANES-1:0]                    present;
  logic        [LANE_COUNT_W-1:0]                    present_count;
  logic        [LANE_COUNT_W-1:0]                    held_count;
  logic                                              open;
  logic        [       LANES-1:0]                    waited;
  logic        [       LANES-1:0]                    open_held;
  logic        [LANE_COUNT_W-1:0]                    rank;
  logic                                              close_at_open;
  logic                                              close_in_window;
  logic                                              close;
  logic        [       LANES-1:0]                    late_code;
  logic        [       LANES-1:0]                    late_now;
  logic        [       LANES-1:0]                    report;

  // Hand-over to the decision
  logic                                              busy_q;
  logic                                              queued_q;
  logic        [       LANES-1:0]                    queued_taken_q;
  logic        [       LANES-1:0]                    queued_late_q;
  logic        [       LANES-1:0]                    queued_report_q;
  lane_code_e  [       LANES-1:0]                    queued_code_q;
  cfg_t                                              queued_cfg_q;
  calo_cfg_t                                         queued_calo_cfg_q;
  logic                                              queued_table_bank_q;
  logic                                              queued_mask_bank_q;
  logic                                              start;
  logic        [       LANES-1:0]                    start_taken;
  logic        [       LANES-1:0]                    start_late;
  logic        [       LANES-1:0]                    start_report;
  lane_code_e  [       LANES-1:0]                    start_code;
  cfg_t                                              close_cfg;
  calo_cfg_t                                         close_calo_cfg;
  logic                                              close_table_bank;
  logic                                              close_mask_bank;

  // Lane events
  logic        [       LANES-1:0]                    done;
  logic        [       LANES-1:0]                    abort;
  logic        [       LANES-1:0]                    late_discard;
  logic        [       LANES-1:0]                    push;
  logic        [       LANES-1:0]                    pop;

  // Decision and release
  logic                                              decided;
  logic                                              discard;
  logic        [       LANES-1:0]                    taken;
  logic        [       LANES-1:0][LANE_BUFFER_W-1:0] taken_buffer;
  logic        [       LANES-1:0]                    keep;
  frame_info_t                                       decision;
  logic                                              ready_q;
  logic                                              release_fire;
  logic                                              discard_fire;
  logic        [     SINCE_W-1:0]                    since_q;
  logic        [      SLOT_W-1:0]                    slot_q;
  logic        [     FRAME_W-1:0]                    expected_q;
  logic                                              expected_known_q;
  cfg_t        [   CFG_DELAY-1:0]                    cfg_pipe_q;
  cfg_t                                              cfg_close_q;
  calo_cfg_t   [   CFG_DELAY-1:0]                    calo_cfg_pipe_q;
  calo_cfg_t                                         calo_cfg_close_q;
  logic        [   CFG_DELAY-1:0]                    table_bank_pipe_q;
  logic        [   CFG_DELAY-1:0]                    mask_bank_pipe_q;
  logic                                              table_bank_close_q;
  logic                                              mask_bank_close_q;

  // Outputs
  logic        [       LANES-1:0][      BUFFERS-1:0] take_d;
  logic        [       LANES-1:0][      BUFFERS-1:0] take_q;
  logic        [       LANES-1:0][      BUFFERS-1:0] free_d;
  logic        [       LANES-1:0][      BUFFERS-1:0] free_q;
  logic                                              close_q;
  logic                                              handover_q;
  logic                                              release_q;
  frame_ctl_t                                        ctl_q;
  calo_cfg_t                                         calo_cfg_q;
  frame_info_t                                       info_q;
  logic        [       LANES-1:0]                    release_late;
  logic        [       LANES-1:0][    BACKLOG_W-1:0] late_backlog_q;
  logic        [       LANES-1:0][      BACKLOG_W:0] late_total;
  logic        [       LANES-1:0]                    late_out_q;
  logic        [       LANES-1:0]                    skewed_q;
  logic        [       LANES-1:0]                    misaligned_q;
  logic                                              discarded_q;

  // Count the lanes that hold a completion and the lanes locked or holding
  assign held = head_valid_q;
  assign present = locked_q | held;
  assign present_count = count_ones(present);
  assign held_count = count_ones(held);

  // Open when half the present lanes, rounded up, hold a completion
  assign open = window_q == WINDOW_IDLE && !queued_q && held != '0 &&
      {held_count, 1'b0} >= {1'b0, present_count};
  assign waited = open ? present : waited_q;
  assign open_held = open ? held : open_held_q;
  assign rank = open ? ((present_count + 1'b1) >> 1) - 1'b1 : rank_q;

  // Close when every waited lane holds or has unlocked, or at the end of the window. A window
  // that closes as it opens waits on every locked lane, and all of them then hold, so that case
  // needs neither lane count and leaves no lane late.
  assign close_at_open = window_q == WINDOW_IDLE && !queued_q && held != '0 &&
      (locked_q & ~held) == '0;
  assign close_in_window = window_q == WINDOW_OPEN &&
      ((waited_q & ~held & locked_q) == '0 || age_q == AGE_W'(SKEW_WINDOW));
  assign close = close_at_open || close_in_window;

  // Mark waited lanes still inside their frame as late
  assign late_code = close_in_window ? waited_q & locked_q & ~held : '0;
  assign late_now = late_q | late_code;

  // Report a pending code at a close that takes nothing from the lane and finds it not late
  assign report = close ? pending_valid_q & ~held & ~late_code : '0;

  // Hand a closed window to the decision once the previous frame has left it
  assign start = !busy_q && (queued_q || close);
  assign start_taken = queued_q ? queued_taken_q : held;
  assign start_late = queued_q ? queued_late_q : late_code;
  assign start_report = queued_q ? queued_report_q : report;
  assign start_code = queued_q ? queued_code_q : pending_code_q;

  // Sample the registers and banks at the close
  assign close_cfg = cfg_pipe_q[CFG_DELAY-1];
  assign close_calo_cfg = calo_cfg_pipe_q[CFG_DELAY-1];
  assign close_table_bank = table_bank_pipe_q[CFG_DELAY-1];
  assign close_mask_bank = mask_bank_pipe_q[CFG_DELAY-1];

  // Sort the lane events
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      done[lane] = lane_event_i[lane].kind == LANE_EV_DONE;
      abort[lane] = lane_event_i[lane].kind == LANE_EV_ABORT;
      late_discard[lane] = done[lane] && late_now[lane];
      push[lane] = done[lane] && !late_now[lane];
      pop[lane] = start && start_taken[lane];
    end
  end

  // Pop the taken completion and push the new one
  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    head_valid_d = head_valid_q;
    tail_valid_d = tail_valid_q;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pop[lane]) begin
        head_d[lane] = tail_q[lane];
        head_valid_d[lane] = tail_valid_q[lane];
        tail_valid_d[lane] = 1'b0;
      end
      if (push[lane]) begin
        if (head_valid_d[lane]) begin
          tail_d[lane] = lane_event_i[lane];
          tail_valid_d[lane] = 1'b1;
        end else begin
          head_d[lane] = lane_event_i[lane];
          head_valid_d[lane] = 1'b1;
        end
      end
    end
  end

  // Keep the late mark until the next completion or a hunt, and the latest pending code until
  // a close reports it
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      late_d[lane] = late_now[lane] && !done[lane] && lane_state_i[lane].locked;
      pending_valid_d[lane] = pending_valid_q[lane] && !report[lane];
      pending_code_d[lane] = pending_code_q[lane];
      if (abort[lane]) begin
        pending_valid_d[lane] = 1'b1;
        case (lane_event_i[lane].cause)
          ABORT_TIMEOUT: pending_code_d[lane] = LANE_TIMEOUT;
          ABORT_OVERRUN: pending_code_d[lane] = LANE_OVERRUN;
          default: pending_code_d[lane] = LANE_CRC;
        endcase
      end
    end
  end

  // Step the window
  always_comb begin
    window_d = window_q;
    age_d = age_q;
    case (window_q)
      WINDOW_IDLE: begin
        if (open) begin
          window_d = close ? WINDOW_IDLE : WINDOW_OPEN;
          age_d = AGE_W'(1);
        end
      end
      WINDOW_OPEN: begin
        age_d = age_q + 1'b1;
        if (close) begin
          window_d = WINDOW_IDLE;
        end
      end
      default: window_d = WINDOW_IDLE;
    endcase
  end

  // Release no earlier than the floor after the previous release
  assign release_fire = (ready_q || (decided && !discard)) &&
      since_q >= SINCE_W'(RELEASE_FLOOR - 1);
  assign discard_fire = decided && discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      head_valid_q <= '0;
      tail_valid_q <= '0;
      locked_q <= '0;
      late_q <= '0;
      pending_valid_q <= '0;
      pending_code_q <= {LANES{LANE_ABSENT}};
      window_q <= WINDOW_IDLE;
      age_q <= '0;
      busy_q <= 1'b0;
      queued_q <= 1'b0;
      queued_taken_q <= '0;
      queued_late_q <= '0;
      queued_report_q <= '0;
      queued_code_q <= {LANES{LANE_ABSENT}};
      queued_cfg_q <= default_cfg();
      queued_calo_cfg_q <= '0;
      queued_table_bank_q <= 1'b0;
      queued_mask_bank_q <= 1'b0;
      waited_q <= '0;
      open_held_q <= '0;
      rank_q <= '0;
      ready_q <= 1'b0;
      since_q <= SINCE_MAX;
      slot_q <= '0;
      expected_q <= '0;
      expected_known_q <= 1'b0;
      cfg_pipe_q <= {CFG_DELAY{default_cfg()}};
      cfg_close_q <= default_cfg();
      calo_cfg_pipe_q <= '0;
      calo_cfg_close_q <= '0;
      table_bank_pipe_q <= '0;
      mask_bank_pipe_q <= '0;
      table_bank_close_q <= 1'b0;
      mask_bank_close_q <= 1'b0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      head_valid_q <= head_valid_d;
      tail_valid_q <= tail_valid_d;
      for (int lane = 0; lane < LANES; lane++) begin
        locked_q[lane] <= lane_state_i[lane].locked;
      end
      late_q <= late_d;
      pending_valid_q <= pending_valid_d;
      pending_code_q <= pending_code_d;
      window_q <= window_d;
      age_q <= age_d;

      // Hold a window that closes behind a frame in flight
      if (start) begin
        busy_q <= 1'b1;
      end else if (release_fire || discard_fire) begin
        busy_q <= 1'b0;
      end
      if (start) begin
        queued_q <= 1'b0;
      end else if (close) begin
        queued_q <= 1'b1;
      end
      if (close && !start) begin
        queued_taken_q <= held;
        queued_late_q <= late_code;
        queued_report_q <= report;
        queued_code_q <= pending_code_q;
        queued_cfg_q <= close_cfg;
        queued_calo_cfg_q <= close_calo_cfg;
        queued_table_bank_q <= close_table_bank;
        queued_mask_bank_q <= close_mask_bank;
      end

      if (open) begin
        waited_q <= waited;
        open_held_q <= open_held;
        rank_q <= rank;
      end
      if (release_fire) begin
        ready_q <= 1'b0;
      end else if (decided && !discard) begin
        ready_q <= 1'b1;
      end
      if (release_fire) begin
        since_q <= '0;
        slot_q <= slot_q + 1'b1;
        expected_q <= decision.frame + 1'b1;
        expected_known_q <= 1'b1;
      end else if (since_q != SINCE_MAX) begin
        since_q <= since_q + 1'b1;
      end
      cfg_pipe_q <= {cfg_pipe_q[CFG_DELAY-2:0], cfg_i};
      calo_cfg_pipe_q <= {calo_cfg_pipe_q[CFG_DELAY-2:0], calo_cfg_i};
      table_bank_pipe_q <= {table_bank_pipe_q[CFG_DELAY-2:0], table_bank_i};
      mask_bank_pipe_q <= {mask_bank_pipe_q[CFG_DELAY-2:0], mask_bank_i};
      if (start) begin
        cfg_close_q <= queued_q ? queued_cfg_q : close_cfg;
        calo_cfg_close_q <= queued_q ? queued_calo_cfg_q : close_calo_cfg;
        table_bank_close_q <= queued_q ? queued_table_bank_q : close_table_bank;
        mask_bank_close_q <= queued_q ? queued_mask_bank_q : close_mask_bank;
      end
    end
  end

  // Decide the frame number and the lane codes
  fsy_align_decide u_decide (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .close_i         (start),
      .taken_i         (start_taken),
      .entry_i         (head_q),
      .open_held_i     (open_held),
      .rank_i          (rank),
      .late_i          (start_late),
      .pending_valid_i (start_report),
      .pending_code_i  (start_code),
      .expected_i      (expected_q),
      .expected_known_i(expected_known_q),
      .decided_o       (decided),
      .discard_o       (discard),
      .taken_o         (taken),
      .buffer_o        (taken_buffer),
      .keep_o          (keep),
      .info_o          (decision)
  );

  // Hold the lane frames and copy the taken ones at release
  fsy_lane_buffers u_buffers (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .write_i  (lane_write_i),
      .event_i  (lane_event_i),
      .load_i   (release_fire),
      .select_i (taken_buffer),
      .keep_i   (keep),
      .raw_o    (raw_o),
      .entries_o(entries_o)
  );

  // Tell each lane which buffer the close took, so it no longer counts as waiting
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      take_d[lane] = '0;
      if (pop[lane]) begin
        take_d[lane][head_q[lane].buffer] = 1'b1;
      end
    end
  end

  // Free the taken buffers at release or discard, and a late completion's buffer at once
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      free_d[lane] = '0;
      if ((release_fire || discard_fire) && taken[lane]) begin
        free_d[lane][taken_buffer[lane]] = 1'b1;
      end
      if (late_discard[lane]) begin
        free_d[lane][lane_event_i[lane].buffer] = 1'b1;
      end
    end
  end

  // Count late codes and late discards, carrying a second one in the same cycle
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      release_late[lane] = release_fire && decision.lane_code[lane] == LANE_LATE;
      late_total[lane] = (BACKLOG_W + 1)'(late_backlog_q[lane]) +
          (BACKLOG_W + 1)'(release_late[lane]) + (BACKLOG_W + 1)'(late_discard[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= '0;
      free_q <= '0;
      close_q <= 1'b0;
      handover_q <= 1'b0;
      release_q <= 1'b0;
      ctl_q <= '0;
      calo_cfg_q <= '0;
      info_q <= '0;
      late_backlog_q <= '0;
      late_out_q <= '0;
      skewed_q <= '0;
      misaligned_q <= '0;
      discarded_q <= 1'b0;
    end else begin
      take_q <= take_d;
      free_q <= free_d;
      close_q <= close;
      handover_q <= start;
      release_q <= release_fire;
      discarded_q <= discard_fire;
      for (int lane = 0; lane < LANES; lane++) begin
        late_out_q[lane] <= late_total[lane] != '0;
        late_backlog_q[lane] <= BACKLOG_W'(late_total[lane] - (late_total[lane] != '0));
        skewed_q[lane] <= release_fire && decision.lane_code[lane] == LANE_SKEWED;
        misaligned_q[lane] <= release_fire && decision.lane_code[lane] == LANE_MISALIGNED;
      end
      if (release_fire) begin
        ctl_q.slot <= slot_q;
        ctl_q.mask_bank <= mask_bank_close_q;
        ctl_q.table_bank <= table_bank_close_q;
        ctl_q.cfg <= cfg_close_q;
        calo_cfg_q <= calo_cfg_close_q;
        info_q <= decision;
      end
    end
  end

  assign buffer_taken_o = take_q;
  assign buffer_free_o = free_q;
  assign close_o = close_q;
  assign handover_o = handover_q;
  assign release_o = release_q;
  assign ctl_o = ctl_q;
  assign calo_cfg_o = calo_cfg_q;
  assign info_o = info_q;
  assign late_o = late_out_q;
  assign skewed_o = skewed_q;
  assign misaligned_o = misaligned_q;
  assign discarded_o = discarded_q;

  // Ignore the receiver state the aligner does not need
  logic unused_state;
  always_comb begin
    unused_state = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      unused_state ^= ^{lane_state_i[lane].in_frame, lane_state_i[lane].held};
    end
  end

  // Check the window and the held completions
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    `FSY_ASSERT_NEVER(HeldOverflow, push[lane] && tail_valid_q[lane] && !pop[lane], clk_i, rst_ni)
    `FSY_ASSERT(TailBehindHead, tail_valid_q[lane] |-> head_valid_q[lane], clk_i, rst_ni)
    `FSY_ASSERT(HeldFitsBuffers, 32'(head_valid_q[lane]) + 32'(tail_valid_q[lane]) <= ($countones(
                lane_state_i[lane].held)), clk_i, rst_ni)
    `FSY_ASSERT(HeldIsRecent,
                head_valid_q[lane] |-> (now_i - head_q[lane].stamp) < TIME_W'(HELD_AGE_LIMIT),
                clk_i, rst_ni)
  end

  // Check the pending codes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_pending
    `FSY_ASSERT(PendingIsLaneLoss,
                pending_valid_q[lane] |->
                    pending_code_q[lane] inside {LANE_CRC, LANE_TIMEOUT, LANE_OVERRUN},
                clk_i, rst_ni)
    `FSY_ASSERT(PendingCodeSteady,
                !abort[lane] |=> pending_code_q[lane] == $past(pending_code_q[lane]), clk_i, rst_ni)
    `FSY_ASSERT(UnreportedPendingKept,
                pending_valid_q[lane] && !(close && !held[lane] && !late_code[lane]) |=>
                    pending_valid_q[lane],
                clk_i, rst_ni)
    `FSY_ASSERT(ReportedPendingCleared,
                close && pending_valid_q[lane] && !held[lane] && !late_code[lane] && !abort[lane]
                |=> !pending_valid_q[lane],
                clk_i, rst_ni)
    `FSY_ASSERT(ReportedPendingDecided,
                start && start_report[lane] |-> ##DECIDE_DELAY decision.lane_code[lane] == $past(
                    start_code[lane], DECIDE_DELAY
                ),
                clk_i, rst_ni)
  end

  // Cover completions that wait beside a queued window
  `FSY_COVER(QueuedLaneCompletesAgain, queued_q && |(queued_taken_q & tail_valid_q), clk_i, rst_ni)
  `FSY_COVER(HeldBesideQueued, queued_q && |(head_valid_q & ~queued_taken_q), clk_i, rst_ni)

  // Form the close and late rules from the lane counts, for their checks
  logic             close_rule;
  logic [LANES-1:0] late_rule;

  assign close_rule = (open || window_q == WINDOW_OPEN) && ((waited & ~held & locked_q) == '0 ||
      window_q == WINDOW_OPEN && age_q == AGE_W'(SKEW_WINDOW));
  assign late_rule = close_rule ? waited & locked_q & ~held : '0;

  `FSY_ASSERT(OneWindowOpen, open |-> window_q == WINDOW_IDLE && !queued_q, clk_i, rst_ni)
  `FSY_ASSERT(CloseAtMostOnce, close |-> !queued_q, clk_i, rst_ni)
  `FSY_ASSERT(CloseByRule, close == close_rule, clk_i, rst_ni)
  `FSY_ASSERT(LateByRule, late_code == late_rule, clk_i, rst_ni)
  `FSY_ASSERT(DecisionWhileClosed, decided |-> busy_q, clk_i, rst_ni)
  `FSY_ASSERT(QueuedWithoutWindow, queued_q |-> window_q == WINDOW_IDLE, clk_i, rst_ni)
  `FSY_ASSERT(QueuedStartsOnceFree, queued_q && !busy_q |-> start, clk_i, rst_ni)
  `FSY_ASSERT(ReadyWhileBusy, ready_q |-> busy_q, clk_i, rst_ni)
  `FSY_ASSERT(WindowBounded, window_q == WINDOW_OPEN |-> age_q <= AGE_W'(SKEW_WINDOW), clk_i,
              rst_ni)
  `FSY_ASSERT(ReleaseSpacing, release_q |=> !release_q [* RELEASE_FLOOR - 1], clk_i, rst_ni)
  `FSY_ASSERT_NEVER(ReleaseAndDiscard, release_fire && discard_fire, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(EventsKnown, lane_event_i, clk_i, rst_ni)

endmodule
