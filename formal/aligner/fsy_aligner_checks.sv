// Aligner frame-order checks

`include "fsy_assert.svh"

module fsy_aligner_checks
  import fsy_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input lane_event_t [ LANES-1:0]                    lane_event_i,
    input lane_state_t [ LANES-1:0]                    lane_state_i,
    input logic        [ LANES-1:0][ LANE_BUFFERS-1:0] buffer_free_i,
    input logic                                        release_i,
    input logic        [TIME_W-1:0]                    anchor_i,
    input logic                                        open_i,
    input logic                                        close_i,
    input logic                                        start_i,
    input logic        [ LANES-1:0]                    start_taken_i,
    input logic                                        release_fire_i,
    input logic                                        discard_fire_i,
    input logic                                        window_closed_i,
    input logic        [ LANES-1:0]                    head_valid_i,
    input lane_event_t [ LANES-1:0]                    head_i,
    input logic        [ LANES-1:0]                    tail_valid_i,
    input lane_event_t [ LANES-1:0]                    tail_i,
    input logic        [ LANES-1:0]                    taken_i,
    input logic        [ LANES-1:0][LANE_BUFFER_W-1:0] taken_buffer_i
);

  // The checks watch the receiver side of the aligner only through its ports: a completion event
  // hands a buffer to the aligner and a buffer_free pulse hands it back. The window signals tie
  // each hand-back to the window that took the completion, from the hand-over of its completions to
  // the decision, which follows its close once the previous frame has left. A receiver judges a header in the
  // cycle before it shows the new frame, and the aligner's held completions in the cycle after
  // the frame shows are the ones the lane held at that header. A frame that ends within those
  // cycles, which only the proof's abstract frames can do, is not judged.

  localparam int unsigned BUFFERS = LANE_BUFFERS;
  localparam int unsigned SINCE_W = 5;
  localparam int unsigned AGE_W = 4;
  localparam logic [SINCE_W-1:0] SINCE_MAX = '1;

  // Completions handed to the aligner and not yet handed back
  logic [  LANES-1:0][      BUFFERS-1:0]              completed_d;
  logic [  LANES-1:0][      BUFFERS-1:0]              completed_q;
  logic [  LANES-1:0][      BUFFERS-1:0]              done;
  logic [  LANES-1:0][      BUFFERS-1:0]              done_q;
  logic [  LANES-1:0][      BUFFERS-1:0]              remaining;
  logic [  LANES-1:0][      BUFFERS-1:0][BUFFERS-1:0] before_d;
  logic [  LANES-1:0][      BUFFERS-1:0][BUFFERS-1:0] before_q;
  logic [  LANES-1:0][      BUFFERS-1:0]              oldest_now;

  // Window in flight, from its hand-over to its release or discard
  logic                                               in_flight_q;
  logic                                               handed_back_q;
  logic                                               handed_back_release_q;
  logic [  LANES-1:0]                                 window_taken_q;
  logic [  LANES-1:0][LANE_BUFFER_W-1:0]              window_buffer_q;
  logic [  LANES-1:0][       TIME_W-1:0]              window_stamp_q;
  logic                                               anchor_taken;
  logic [  LANES-1:0]                                 window_free_ok;

  // Release spacing and window age
  logic [SINCE_W-1:0]                                 since_release_q;
  logic                                               waiting_q;
  logic [  AGE_W-1:0]                                 wait_age_q;
  logic [SINCE_W-1:0]                                 since_open_d;
  logic [SINCE_W-1:0]                                 since_open_q;

  // Holders of each completion
  logic [  LANES-1:0][      BUFFERS-1:0]              in_head;
  logic [  LANES-1:0][      BUFFERS-1:0]              in_tail;
  logic [  LANES-1:0][      BUFFERS-1:0]              in_window;
  logic [  LANES-1:0][      BUFFERS-1:0]              held_once;

  // Overrun judgement of each frame start
  logic [  LANES-1:0]                                 in_frame_q;
  logic [  LANES-1:0]                                 started;
  logic [  LANES-1:0]                                 judging_q;
  logic [  LANES-1:0]                                 judged_q;
  logic [  LANES-1:0]                                 two_held_q;
  logic [  LANES-1:0]                                 overrun_event;
  logic [  LANES-1:0]                                 overrun_exact;

  // Track the completions by lane and buffer, and the oldest one of each lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int b = 0; b < BUFFERS; b++) begin
        done[lane][b] = lane_event_i[lane].kind == LANE_EV_DONE &&
            lane_event_i[lane].buffer == LANE_BUFFER_W'(b);
        in_head[lane][b] = head_valid_i[lane] && head_i[lane].buffer == LANE_BUFFER_W'(b);
        in_tail[lane][b] = tail_valid_i[lane] && tail_i[lane].buffer == LANE_BUFFER_W'(b);
        in_window[lane][b] = window_closed_i && taken_i[lane] &&
            taken_buffer_i[lane] == LANE_BUFFER_W'(b);
        held_once[lane][b] = 2'(in_head[lane][b]) + 2'(in_tail[lane][b]) +
            2'(in_window[lane][b]) + 2'(buffer_free_i[lane][b]) == 2'(completed_q[lane][b]);
      end
      remaining[lane] = completed_q[lane] & ~buffer_free_i[lane];
      completed_d[lane] = remaining[lane] | done[lane];

      // Order the completions: a new one comes after every one still held
      before_d[lane] = before_q[lane];
      for (int b = 0; b < BUFFERS; b++) begin
        if (done[lane][b]) begin
          for (int a = 0; a < BUFFERS; a++) begin
            before_d[lane][a][b] = remaining[lane][a];
            before_d[lane][b][a] = 1'b0;
          end
        end
      end
      for (int b = 0; b < BUFFERS; b++) begin
        oldest_now[lane][b] = remaining[lane][b];
        for (int a = 0; a < BUFFERS; a++) begin
          if (remaining[lane][a] && before_q[lane][a][b]) begin
            oldest_now[lane][b] = 1'b0;
          end
        end
      end
    end
  end

  // Find frame starts and the overruns that refuse them
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      started[lane] = lane_state_i[lane].in_frame && !in_frame_q[lane];
      overrun_event[lane] = lane_event_i[lane].kind == LANE_EV_ABORT &&
          lane_event_i[lane].cause == ABORT_OVERRUN;
      overrun_exact[lane] = judged_q[lane] ? overrun_event[lane] == two_held_q[lane] :
          !overrun_event[lane];
    end
  end

  // Compare the handed-back buffers and the anchor with the window that closed. A completion that
  // arrived late in the cycle before may be handed back beside the window's own, since a window
  // queued behind the release can mark the lane late.
  always_comb begin
    anchor_taken = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (window_taken_q[lane] && window_stamp_q[lane] == anchor_i) begin
        anchor_taken = 1'b1;
      end
      window_free_ok[lane] = !window_taken_q[lane] ||
          (buffer_free_i[lane][window_buffer_q[lane]] &&
           (buffer_free_i[lane] & ~(BUFFERS'(1) << window_buffer_q[lane]) & ~done_q[lane]) == '0);
    end
  end

  // Count the cycles since the latest opening, zero in the opening cycle
  assign since_open_d = open_i ? '0 : since_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= '0;
      done_q <= '0;
      before_q <= '0;
      in_flight_q <= 1'b0;
      handed_back_q <= 1'b0;
      handed_back_release_q <= 1'b0;
      window_taken_q <= '0;
      window_buffer_q <= '0;
      window_stamp_q <= '0;
      since_release_q <= SINCE_MAX;
      waiting_q <= 1'b0;
      wait_age_q <= '0;
      since_open_q <= SINCE_MAX;
      in_frame_q <= '0;
      judging_q <= '0;
      judged_q <= '0;
      two_held_q <= '0;
    end else begin
      completed_q <= completed_d;
      done_q <= done;
      before_q <= before_d;

      // Note what the aligner held when each new frame was judged
      for (int lane = 0; lane < LANES; lane++) begin
        in_frame_q[lane] <= lane_state_i[lane].in_frame;
        judged_q[lane]   <= judging_q[lane] && lane_state_i[lane].in_frame;
      end
      judging_q  <= started;
      two_held_q <= head_valid_i & tail_valid_i;

      // Open a window record at the hand-over and end it at the release or discard
      if (start_i) begin
        in_flight_q <= 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          window_taken_q[lane]  <= start_taken_i[lane];
          window_buffer_q[lane] <= head_i[lane].buffer;
          window_stamp_q[lane]  <= head_i[lane].stamp;
        end
      end else if (release_fire_i || discard_fire_i) begin
        in_flight_q <= 1'b0;
      end
      handed_back_q <= release_fire_i || discard_fire_i;
      handed_back_release_q <= release_fire_i;

      // Count the cycles since the last release
      if (release_i) begin
        since_release_q <= '0;
      end else if (since_release_q != SINCE_MAX) begin
        since_release_q <= since_release_q + 1'b1;
      end

      // Age the open window
      if (open_i && !close_i) begin
        waiting_q  <= 1'b1;
        wait_age_q <= AGE_W'(1);
      end else if (close_i) begin
        waiting_q <= 1'b0;
      end else if (waiting_q) begin
        wait_age_q <= wait_age_q + 1'b1;
      end
      if (since_open_d != SINCE_MAX) begin
        since_open_q <= since_open_d + 1'b1;
      end else begin
        since_open_q <= SINCE_MAX;
      end
    end
  end

`ifdef FSY_PROOF

  // One-expression forms for the proof

  // Order: one window in flight, released or discarded once
  StartWithNoneInFlight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start_i || !in_flight_q);
  FireOnlyInFlight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(release_fire_i || discard_fire_i) || in_flight_q);
  ReleaseOrDiscard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(release_fire_i && discard_fire_i));
  ReleaseIsWindow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i == handed_back_release_q);
  ReleaseAnchorTaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !release_i || anchor_taken);

  // Spacing and progress
  ReleaseSpacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !release_i || since_release_q >= SINCE_W'(RELEASE_FLOOR - 1));
  WindowClosesInTime :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !waiting_q || close_i || wait_age_q < AGE_W'(SKEW_WINDOW));
  HandoverInTime :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !start_i || since_open_d <= SINCE_W'(RELEASE_FLOOR - 1));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_proof_lane

    // Conservation: each completion handed back once, by its window or as late
    WindowHandsBack :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !handed_back_q || window_free_ok[lane]);
    TakeOldest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(start_i && start_taken_i[lane]) ||
        oldest_now[lane][head_i[lane].buffer]);

    // Overrun: a started frame is dropped exactly when two completions were held at its header,
    // and every good header starts a frame
    OverrunExact :
    assert property (@(posedge clk_i) disable iff (!rst_ni) overrun_exact[lane]);

    for (genvar b = 0; b < BUFFERS; b++) begin : g_proof_buffer
      FreeOnlyCompleted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !buffer_free_i[lane][b] || completed_q[lane][b]);
      DoneOnFreeBuffer :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !done[lane][b] || !completed_q[lane][b]);
      HeldOnce :
      assert property (@(posedge clk_i) disable iff (!rst_ni) held_once[lane][b]);
    end
  end

`else

  // Concurrent forms for simulation. The release spacing is the aligner's own ReleaseSpacing.

  // Order: one window in flight, released or discarded once
  `FSY_ASSERT(StartWithNoneInFlight, start_i |-> !in_flight_q, clk_i, rst_ni)
  `FSY_ASSERT(FireOnlyInFlight, release_fire_i || discard_fire_i |-> in_flight_q, clk_i, rst_ni)
  `FSY_ASSERT(ReleaseIsWindow, release_i == handed_back_release_q, clk_i, rst_ni)
  `FSY_ASSERT(ReleaseAnchorTaken, release_i |-> anchor_taken, clk_i, rst_ni)

  // Progress
  `FSY_ASSERT(WindowClosesInTime, open_i |-> ##[0:SKEW_WINDOW] close_i, clk_i, rst_ni)
  `FSY_ASSERT(HandoverInTime, start_i |-> since_open_d <= SINCE_W'(RELEASE_FLOOR - 1), clk_i,
              rst_ni)

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sim_lane

    // Conservation: each completion handed back once, by its window or as late
    `FSY_ASSERT(WindowHandsBack, handed_back_q |-> window_free_ok[lane], clk_i, rst_ni)
    `FSY_ASSERT(TakeOldest,
                start_i && start_taken_i[lane] |-> oldest_now[lane][head_i[lane].buffer], clk_i,
                rst_ni)

    // Overrun: a started frame is dropped exactly when two completions were held at its header,
    // and every good header starts a frame
    `FSY_ASSERT(OverrunExact,
                started[lane] ##1 lane_state_i[lane].in_frame |=> overrun_event[lane] == $past(
                    head_valid_i[lane] && tail_valid_i[lane]
                ),
                clk_i, rst_ni)
    `FSY_ASSERT_NEVER(OverrunOnlyJudged, overrun_event[lane] && !judged_q[lane], clk_i, rst_ni)

    for (genvar b = 0; b < BUFFERS; b++) begin : g_sim_buffer
      `FSY_ASSERT(FreeOnlyCompleted, buffer_free_i[lane][b] |-> completed_q[lane][b], clk_i, rst_ni)
      `FSY_ASSERT(DoneOnFreeBuffer, done[lane][b] |-> !completed_q[lane][b], clk_i, rst_ni)
      `FSY_ASSERT(HeldOnce, held_once[lane][b], clk_i, rst_ni)
    end
  end

`endif

endmodule

// Attach the checks to every aligner
bind fsy_aligner fsy_aligner_checks u_checks (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lane_event_i   (lane_event_i),
    .lane_state_i   (lane_state_i),
    .buffer_free_i  (buffer_free_o),
    .release_i      (release_o),
    .anchor_i       (info_o.anchor),
    .open_i         (open),
    .close_i        (close),
    .start_i        (start),
    .start_taken_i  (start_taken),
    .release_fire_i (release_fire),
    .discard_fire_i (discard_fire),
    .window_closed_i(busy_q),
    .head_valid_i   (head_valid_q),
    .head_i         (head_q),
    .tail_valid_i   (tail_valid_q),
    .tail_i         (tail_q),
    .taken_i        (taken),
    .taken_buffer_i (taken_buffer)
);
