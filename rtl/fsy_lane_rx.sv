// Lane receiver

`include "fsy_assert.svh"

module fsy_lane_rx
  import fsy_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic        [   BEAT_BITS-1:0] data_i,
    input  logic        [      TIME_W-1:0] now_i,
    input  logic        [             5:0] timeout_i,
    input  logic                           time_enable_i,
    input  logic        [LANE_BUFFERS-1:0] buffer_taken_i,
    input  logic        [LANE_BUFFERS-1:0] buffer_free_i,
    output lane_write_t                    write_o,
    output lane_event_t                    event_o,
    output lane_state_t                    state_o
);

  // A completion is stamped with now_i in the cycle after its trailer is at the port, when the
  // trailer sits in the input register.

  localparam int unsigned BUFFERS = LANE_BUFFERS;
  localparam int unsigned IDLE_W = 6;
  localparam int unsigned GAP_W = 5;
  localparam int unsigned ID_W = 8;
  localparam int unsigned MARKER_W = 16;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned TIME_LOW = 32;
  localparam int unsigned CHECK_LOW = 36;
  localparam logic [ID_W-1:0] LANE_ID = ID_W'(LANE);
  localparam logic [BEAT_IDX_W-1:0] FIRST_TIME_BEAT = BEAT_IDX_W'(HIT_BEATS);
  localparam logic [TIME_BEATS_W-1:0] TIME_BEATS_BAD = '1;
  localparam logic [GAP_W-1:0] GAP_MAX = '1;

  typedef enum logic [1:0] {
    RX_HUNT,
    RX_RECEIVE,
    RX_IDLE
  } rx_state_e;

  // Input register
  logic                            valid_q;
  logic        [    BEAT_BITS-1:0] data_q;
  logic                            time_enable_q;

  // Receiver state
  rx_state_e                       state_d;
  rx_state_e                       state_q;
  logic        [   BEAT_IDX_W-1:0] beat_d;
  logic        [   BEAT_IDX_W-1:0] beat_q;
  logic        [   BEAT_IDX_W-1:0] last_beat_d;
  logic        [   BEAT_IDX_W-1:0] last_beat_q;
  logic        [ TIME_BEATS_W-1:0] time_beats_d;
  logic        [ TIME_BEATS_W-1:0] time_beats_q;
  logic        [LANE_BUFFER_W-1:0] buffer_d;
  logic        [LANE_BUFFER_W-1:0] buffer_q;
  logic                            placed_d;
  logic                            placed_q;
  logic        [      BUFFERS-1:0] in_use_d;
  logic        [      BUFFERS-1:0] in_use_q;
  logic        [      BUFFERS-1:0] taken_d;
  logic        [      BUFFERS-1:0] taken_q;
  logic        [              1:0] judge_d;
  logic        [              1:0] judge_q;
  logic        [      FRAME_W-1:0] frame_q;
  logic        [       IDLE_W-1:0] idle_d;
  logic        [       IDLE_W-1:0] idle_q;
  logic        [        GAP_W-1:0] gap_d;
  logic        [        GAP_W-1:0] gap_q;
  logic                            trailer_seen_q;
  logic                            previous_valid_q;
  logic        [      FRAME_W-1:0] previous_q;

  // Beat decode
  logic        [     MARKER_W-1:0] marker;
  logic        [         ID_W-1:0] lane_id;
  logic        [ TIME_BEATS_W-1:0] header_time;
  logic        [ TIME_BEATS_W-1:0] header_check;
  logic                            time_field_ok;
  logic        [        CRC_W-1:0] crc;
  logic                            good_header;
  logic                            good_trailer;
  logic                            locked;
  logic                            data_beat;
  logic                            time_beat;
  logic                            trailer_beat;
  logic                            header_seen;

  // Buffer allocation and overrun
  logic        [      BUFFERS-1:0] in_use_now;
  logic        [      BUFFERS-1:0] receiving;
  logic        [      BUFFERS-1:0] waiting;
  logic                            two_waiting;
  logic                            buffer_spare;
  logic        [LANE_BUFFER_W-1:0] free_index;
  logic                            provisional;
  logic                            start;
  logic                            place;
  logic                            overrun;

  // Lane errors
  logic                            framing_error;
  logic                            timeout;
  logic                            timeout_receive;
  logic                            seq_error;
  logic                            cadence_error;
  logic                            free_buffer;

  // Outputs
  lane_write_t                     write_d;
  lane_write_t                     write_q;
  lane_event_t                     event_d;
  lane_event_t                     event_q;

  // Register the lane input with the enable of the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q <= '0;
      time_enable_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
      data_q <= data_i;
      time_enable_q <= time_enable_i;
    end
  end

  // Decode the beat
  assign marker = data_q[63:48];
  assign lane_id = data_q[47:40];
  assign header_time = data_q[TIME_LOW+:TIME_BEATS_W];
  assign header_check = data_q[CHECK_LOW+:TIME_BEATS_W];
  assign time_field_ok = !time_enable_q ||
      (header_check == ~header_time && header_time != TIME_BEATS_BAD);
  assign good_header = valid_q && marker == HEADER_MARKER && lane_id == LANE_ID && time_field_ok;
  assign good_trailer = marker == TRAILER_MARKER && lane_id == LANE_ID && data_q[CRC_W-1:0] == crc;
  assign locked = state_q != RX_HUNT;
  assign data_beat = valid_q && state_q == RX_RECEIVE && beat_q != last_beat_q;
  assign time_beat = data_beat && beat_q >= FIRST_TIME_BEAT;
  assign trailer_beat = valid_q && state_q == RX_RECEIVE && beat_q == last_beat_q;
  assign header_seen = good_header && state_q != RX_RECEIVE;

  // Count the completions that no window has taken. A buffer taken by a window stays in use
  // until its frame is released, and the frame being received is not a completion.
  assign in_use_now = in_use_q & ~buffer_free_i;
  assign taken_d = (taken_q | buffer_taken_i) & in_use_now;
  assign receiving = state_q == RX_RECEIVE && placed_q ? BUFFERS'(1) << buffer_q : '0;
  assign waiting = in_use_now & ~taken_d & ~receiving;
  assign two_waiting = (waiting[0] && waiting[1]) || (waiting[0] && waiting[2]) ||
      (waiting[1] && waiting[2]);
  assign buffer_spare = in_use_now != '1;

  // Judge a header that finds two completions waiting two cycles later, when every take and late
  // discard that the aligner made before that header has arrived. The frame is received meanwhile
  // and dropped if both are still waiting.
  assign start = header_seen;
  assign provisional = header_seen && two_waiting;
  assign overrun = judge_q[1] && two_waiting;
  assign judge_d = {judge_q[0], provisional};

  // Place the frame in a free buffer at its first hit beat, not at the header, because an accepted
  // header can find all three buffers in use. By the first hit beat the aligner has freed every
  // late completion before the header and every frame that left its decision 6 or more cycles
  // before the header. A hand-over comes at least 5 cycles after the previous frame left, so of the
  // frames taken before the header only the last one can still hold a buffer. With at most one
  // completion held at an accepted header, a buffer is then free. A refused frame may find none,
  // and its beats are not written.
  assign place = data_beat && beat_q == '0 && buffer_spare && !overrun;
  assign placed_d = start ? 1'b0 : (placed_q || place) && state_d == RX_RECEIVE;

  always_comb begin
    free_index = '0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (!in_use_now[b]) begin
        free_index = LANE_BUFFER_W'(b);
      end
    end
  end

  assign buffer_d = place ? free_index : buffer_q;

  // Take T from the header when time beats are enabled
  assign time_beats_d = start ? (time_enable_q ? header_time : '0) : time_beats_q;
  assign last_beat_d = start ? FIRST_TIME_BEAT + BEAT_IDX_W'(time_beats_d) : last_beat_q;

  // Flag a beat other than a good header after a frame
  assign framing_error = valid_q && state_q == RX_IDLE && !good_header;

  // Count beatless cycles while locked
  assign timeout = locked && !valid_q && 7'(idle_q) + 7'd1 >= 7'(timeout_i);
  assign timeout_receive = timeout && state_q == RX_RECEIVE;
  assign idle_d = !locked || valid_q ? '0 : idle_q + IDLE_W'(idle_q != '1);

  // Check the frame number and the trailer spacing
  assign seq_error = previous_valid_q && frame_q != previous_q + 1'b1;
  assign cadence_error = trailer_seen_q && gap_q < GAP_W'(CADENCE_MIN);
  assign gap_d = trailer_beat ? GAP_W'(1) : gap_q + GAP_W'(gap_q != GAP_MAX);

  // Step the receiver
  always_comb begin
    state_d = state_q;
    case (state_q)
      RX_HUNT: begin
        if (start) begin
          state_d = RX_RECEIVE;
        end
      end
      RX_RECEIVE: begin
        if (trailer_beat) begin
          state_d = good_trailer ? RX_IDLE : RX_HUNT;
        end else if (timeout || overrun) begin
          state_d = RX_HUNT;
        end
      end
      RX_IDLE: begin
        if (start) begin
          state_d = RX_RECEIVE;
        end else if (valid_q || timeout) begin
          state_d = RX_HUNT;
        end
      end
      default: state_d = RX_HUNT;
    endcase
  end

  // Count hit and time beats
  always_comb begin
    beat_d = beat_q;
    if (start) begin
      beat_d = '0;
    end else if (data_beat) begin
      beat_d = beat_q + BEAT_IDX_W'(1);
    end
  end

  // Drop a partial or refused frame's buffer
  assign free_buffer = (timeout_receive || overrun) && placed_q;

  always_comb begin
    in_use_d = in_use_now;
    if (place) begin
      in_use_d[buffer_d] = 1'b1;
    end
    if (free_buffer) begin
      in_use_d[buffer_q] = 1'b0;
    end
  end

  // Form the hit and time beat write, beat HB + j for time beat j
  always_comb begin
    write_d.we = data_beat && (placed_q || place) && !overrun;
    write_d.buffer = buffer_d;
    write_d.beat = beat_q;
    write_d.data = data_q;
  end

  // Form the event
  always_comb begin
    event_d = '0;
    event_d.kind = LANE_EV_NONE;
    event_d.cause = ABORT_CRC;
    event_d.buffer = buffer_q;
    event_d.time_beats = time_beats_q;
    event_d.frame = frame_q;
    event_d.stamp = now_i;
    if (trailer_beat) begin
      event_d.kind = LANE_EV_DONE;
      event_d.crc_ok = good_trailer;
      event_d.seq_error = good_trailer && seq_error;
      event_d.cadence_error = cadence_error;
    end else if (framing_error) begin
      event_d.kind  = LANE_EV_ABORT;
      event_d.cause = ABORT_CRC;
    end else if (overrun) begin
      event_d.kind  = LANE_EV_ABORT;
      event_d.cause = ABORT_OVERRUN;
    end else if (timeout_receive) begin
      event_d.kind  = LANE_EV_ABORT;
      event_d.cause = ABORT_TIMEOUT;
    end
  end

  // Update the control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RX_HUNT;
      beat_q <= '0;
      last_beat_q <= FIRST_TIME_BEAT;
      time_beats_q <= '0;
      buffer_q <= '0;
      placed_q <= 1'b0;
      in_use_q <= '0;
      taken_q <= '0;
      judge_q <= '0;
      frame_q <= '0;
      idle_q <= '0;
      gap_q <= GAP_MAX;
      trailer_seen_q <= 1'b0;
      previous_valid_q <= 1'b0;
      previous_q <= '0;
      write_q <= '0;
      event_q <= '0;
    end else begin
      state_q <= state_d;
      beat_q <= beat_d;
      last_beat_q <= last_beat_d;
      time_beats_q <= time_beats_d;
      buffer_q <= buffer_d;
      placed_q <= placed_d;
      in_use_q <= in_use_d;
      taken_q <= taken_d;
      judge_q <= judge_d;
      idle_q <= idle_d;
      gap_q <= gap_d;
      write_q <= write_d;
      event_q <= event_d;
      if (start) begin
        frame_q <= data_q[FRAME_W-1:0];
      end
      if (trailer_beat) begin
        trailer_seen_q <= 1'b1;
      end
      if (trailer_beat && good_trailer) begin
        previous_valid_q <= 1'b1;
        previous_q <= frame_q;
      end
    end
  end

  // Check the trailer against the CRC of the header, hit and time beats. The CRC restarts at every
  // good header, refused or not, to keep the buffer state out of its path.
  fsy_crc32_64 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(header_seen),
      .valid_i(header_seen || data_beat),
      .data_i (data_q),
      .crc_o  (crc)
  );

  assign write_o = write_q;
  assign event_o = event_q;
  assign state_o.locked = state_q != RX_HUNT;
  assign state_o.in_frame = state_q == RX_RECEIVE;
  assign state_o.held = in_use_q;

  if (LANE >= LANES) begin : g_lane_check
    $error("Lane %0d out of range", LANE);
  end

  // Buffer ownership
  `FSY_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(FreeKnown, buffer_free_i, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(TimeEnableKnown, time_enable_i, clk_i, rst_ni)
  `FSY_ASSERT(FreeOnlyInUse, (buffer_free_i & ~in_use_q) == '0, clk_i, rst_ni)
  `FSY_ASSERT(FreeNotReceiving, (receiving & buffer_free_i) == '0, clk_i, rst_ni)
  `FSY_ASSERT(NoReallocation, place |-> !in_use_now[buffer_d], clk_i, rst_ni)
  `FSY_ASSERT(TakenOnlyInUse, (buffer_taken_i & ~in_use_q) == '0, clk_i, rst_ni)
  `FSY_ASSERT(TakenNotReceiving, (receiving & taken_d) == '0, clk_i, rst_ni)
  `FSY_ASSERT(OneTakenAwaitsRelease, $onehot0(taken_q), clk_i, rst_ni)
  `FSY_ASSERT(ReceiveOwnsBuffer, (receiving & ~in_use_q) == '0, clk_i, rst_ni)
  `FSY_ASSERT(PlacedOnlyReceiving, placed_q |-> state_q == RX_RECEIVE, clk_i, rst_ni)
  `FSY_ASSERT(WriteOnlyPlaced, write_d.we |-> placed_d, clk_i, rst_ni)

  // Check that a frame whose first hit beat found no free buffer is refused by the next cycle
  `FSY_ASSERT(UnplacedFrameRefused, state_q == RX_RECEIVE && beat_q != '0 && !placed_q |-> overrun,
              clk_i, rst_ni)
  `FSY_COVER(HeaderFindsNoBuffer, header_seen && !buffer_spare, clk_i, rst_ni)

  // Overrun judgement
  `FSY_ASSERT(AtMostTwoWaiting, $countones(waiting) <= 2, clk_i, rst_ni)
  `FSY_ASSERT(JudgeWhileReceiving, judge_q != '0 |-> state_q == RX_RECEIVE, clk_i, rst_ni)
  `FSY_ASSERT(JudgeBeforeTrailer, judge_q != '0 |-> !trailer_beat && beat_q <= 2, clk_i, rst_ni)

  // Hit and time beats
  `FSY_ASSERT(BeatInRange, beat_q <= last_beat_q, clk_i, rst_ni)
  `FSY_ASSERT(TimeBeatsInRange, 32'(time_beats_q) <= TIME_BEATS_MAX, clk_i, rst_ni)
  `FSY_ASSERT(LastBeatMatchesTime, last_beat_q == FIRST_TIME_BEAT + BEAT_IDX_W'(time_beats_q),
              clk_i, rst_ni)
  `FSY_ASSERT(TimeOnlyWhenEnabled, start && !time_enable_q |-> time_beats_d == '0, clk_i, rst_ni)
  `FSY_ASSERT(FrameKeepsTime, !start |=> $stable(time_beats_q), clk_i, rst_ni)
  `FSY_ASSERT(TimeBeatInReceive, time_beat |-> state_q == RX_RECEIVE && time_beats_q != '0, clk_i,
              rst_ni)
  `FSY_ASSERT(WriteInFrame, write_d.we |-> beat_q < last_beat_q, clk_i, rst_ni)
  `FSY_ASSERT(WriteInBuffer, write_q.we |-> 32'(write_q.beat) < BUFFER_BEATS, clk_i, rst_ni)
  `FSY_ASSERT(DoneCarriesTime,
              event_q.kind == LANE_EV_DONE |-> 32'(event_q.time_beats) <= TIME_BEATS_MAX, clk_i,
              rst_ni)

  // Events
  `FSY_ASSERT(OneEventKind, $onehot0({trailer_beat, framing_error, overrun, timeout_receive}),
              clk_i, rst_ni)
  `FSY_ASSERT_NEVER(EventKindValid, event_q.kind == lane_event_e'(2'd3), clk_i, rst_ni)
  `FSY_ASSERT(TimeoutInRange, 32'(timeout_i) >= TIMEOUT_MIN && 32'(timeout_i) <= TIMEOUT_MAX,
              clk_i, rst_ni)

endmodule
