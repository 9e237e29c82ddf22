// Aligner proof harness

module fsy_aligner_props
  import fsy_pkg::*;
#(
    parameter int unsigned ACTIVE_LANES = LANES,
    parameter bit FIXED_START = 1'b0,
    parameter logic [TIME_W-1:0] START = '0
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic [TIME_W-1:0]              now_start_i,
    input logic [ LANES-1:0]              beat_i,
    input logic [ LANES-1:0]              header_i,
    input logic [ LANES-1:0]              trailer_i,
    input logic [ LANES-1:0]              crc_ok_i,
    input logic [ LANES-1:0]              timeout_i,
    input logic [ LANES-1:0]              seq_error_i,
    input logic [ LANES-1:0]              cadence_error_i,
    input logic [ LANES-1:0][FRAME_W-1:0] frame_i,
    input cfg_t                           cfg_i,
    input logic                           table_bank_i,
    input logic                           mask_bank_i
);

  // Each lane is the receiver's control logic with its beats abstracted: a beat is a good header,
  // a hit beat, a trailer with a free CRC outcome or any other beat, and a time-out may end any
  // beatless cycle of a locked lane. Frames may therefore be any length from one beat on. The hit
  // data is not driven, so the lane buffers and the raw frame fall out of the proof. A header
  // that finds two completions waiting is judged two cycles later, and a trailer or time-out
  // before then counts as a hit beat or an idle cycle, because the receiver's shortest frame and
  // time-out are longer than that. A frame takes its buffer at its first hit beat, and a trailer
  // before any hit beat also counts as one, because a lane frame has at least one.

  localparam int unsigned BUFFERS = LANE_BUFFERS;

  typedef enum logic [1:0] {
    RX_HUNT,
    RX_RECEIVE,
    RX_IDLE
  } rx_state_e;

  logic        [TIME_W-1:0]              now_q;
  logic                                  started_q = 1'b0;
  lane_write_t [ LANES-1:0]              lane_write;
  lane_event_t [ LANES-1:0]              lane_event_q;
  lane_state_t [ LANES-1:0]              lane_state;
  logic        [ LANES-1:0][BUFFERS-1:0] buffer_taken;
  logic        [ LANES-1:0][BUFFERS-1:0] buffer_free;

  // Aligner outputs
  logic                                  released;
  frame_ctl_t                            ctl;
  frame_info_t                           info;
  sl_plane_t   [ LANES-1:0]              raw;
  logic        [ LANES-1:0]              late;
  logic        [ LANES-1:0]              skewed;
  logic        [ LANES-1:0]              misaligned;
  logic                                  discarded;

  // Start in reset and stay out of it
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Keep the lanes above the proof size hunting
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane >= ACTIVE_LANES) begin
        assume (!beat_i[lane]);
      end
    end
  end

  // Pin the cycle counter's start value where a task asks for it
  always_comb begin
    if (FIXED_START) begin
      assume (now_start_i == START);
    end
  end

  // Count cycles from a free start value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= now_start_i;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    rx_state_e                       state_d;
    rx_state_e                       state_q;
    logic        [LANE_BUFFER_W-1:0] buffer_d;
    logic        [LANE_BUFFER_W-1:0] buffer_q;
    logic                            placed_d;
    logic                            placed_q;
    logic                            hit_seen_q;
    logic        [      BUFFERS-1:0] in_use_now;
    logic        [      BUFFERS-1:0] in_use_d;
    logic        [      BUFFERS-1:0] in_use_q;
    logic        [      BUFFERS-1:0] taken_d;
    logic        [      BUFFERS-1:0] taken_q;
    logic        [      BUFFERS-1:0] receiving;
    logic        [      BUFFERS-1:0] waiting;
    logic                            two_waiting;
    logic                            buffer_spare;
    logic        [              1:0] judge_d;
    logic        [              1:0] judge_q;
    logic        [LANE_BUFFER_W-1:0] free_index;
    logic        [      FRAME_W-1:0] frame_q;
    logic                            locked;
    logic                            header_seen;
    logic                            provisional;
    logic                            overrun;
    logic                            start;
    logic                            place;
    logic                            hit_beat;
    logic                            trailer_beat;
    logic                            framing_error;
    logic                            timeout;
    logic                            timeout_receive;
    lane_event_t                     event_d;

    // Decode the abstract beat
    assign locked = state_q != RX_HUNT;
    assign header_seen = beat_i[lane] && header_i[lane] && state_q != RX_RECEIVE;
    assign trailer_beat = beat_i[lane] && trailer_i[lane] && state_q == RX_RECEIVE && judge_q == '0 &&
        hit_seen_q;
    assign hit_beat = beat_i[lane] && state_q == RX_RECEIVE && !trailer_beat;
    assign framing_error = beat_i[lane] && !header_i[lane] && state_q == RX_IDLE;
    assign timeout = locked && !beat_i[lane] && timeout_i[lane] && judge_q == '0;
    assign timeout_receive = timeout && state_q == RX_RECEIVE;

    // Judge a header two cycles later if two completions wait, and take a buffer at the first hit
    // beat
    assign in_use_now = in_use_q & ~buffer_free[lane];
    assign taken_d = (taken_q | buffer_taken[lane]) & in_use_now;
    assign receiving = state_q == RX_RECEIVE && placed_q ? BUFFERS'(1) << buffer_q : '0;
    assign waiting = in_use_now & ~taken_d & ~receiving;
    assign two_waiting = (waiting[0] && waiting[1]) || (waiting[0] && waiting[2]) ||
        (waiting[1] && waiting[2]);
    assign buffer_spare = in_use_now != '1;
    assign start = header_seen;
    assign provisional = header_seen && two_waiting;
    assign overrun = judge_q[1] && two_waiting;
    assign judge_d = {judge_q[0], provisional};
    assign place = hit_beat && !hit_seen_q && buffer_spare && !overrun;
    assign placed_d = start ? 1'b0 : placed_q || place;

    always_comb begin
      free_index = '0;
      for (int b = BUFFERS - 1; b >= 0; b--) begin
        if (!in_use_now[b]) begin
          free_index = LANE_BUFFER_W'(b);
        end
      end
    end

    assign buffer_d = place ? free_index : buffer_q;

    always_comb begin
      in_use_d = in_use_now;
      if (place) begin
        in_use_d[buffer_d] = 1'b1;
      end
      if ((timeout_receive || overrun) && placed_q) begin
        in_use_d[buffer_q] = 1'b0;
      end
    end

    // Step the lane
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
            state_d = crc_ok_i[lane] ? RX_IDLE : RX_HUNT;
          end else if (timeout || overrun) begin
            state_d = RX_HUNT;
          end
        end
        RX_IDLE: begin
          if (start) begin
            state_d = RX_RECEIVE;
          end else if (beat_i[lane] || timeout) begin
            state_d = RX_HUNT;
          end
        end
        default: state_d = RX_HUNT;
      endcase
    end

    // Form the event
    always_comb begin
      event_d = '0;
      event_d.kind = LANE_EV_NONE;
      event_d.cause = ABORT_CRC;
      event_d.buffer = buffer_q;
      event_d.frame = frame_q;
      event_d.stamp = now_q;
      if (trailer_beat) begin
        event_d.kind = LANE_EV_DONE;
        event_d.crc_ok = crc_ok_i[lane];
        event_d.seq_error = crc_ok_i[lane] && seq_error_i[lane];
        event_d.cadence_error = cadence_error_i[lane];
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

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= RX_HUNT;
        buffer_q <= '0;
        placed_q <= 1'b0;
        hit_seen_q <= 1'b0;
        in_use_q <= '0;
        taken_q <= '0;
        judge_q <= '0;
        frame_q <= '0;
        lane_event_q[lane] <= '0;
      end else begin
        state_q <= state_d;
        buffer_q <= buffer_d;
        placed_q <= placed_d;
        hit_seen_q <= !start && (hit_seen_q || hit_beat);
        in_use_q <= in_use_d;
        taken_q <= taken_d;
        judge_q <= judge_d;
        lane_event_q[lane] <= event_d;
        if (start) begin
          frame_q <= frame_i[lane];
        end
      end
    end

    // Check that a frame whose first hit beat found no free buffer is refused by the next cycle
    UnplacedFrameRefused :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(state_q == RX_RECEIVE && hit_seen_q && !placed_q) || overrun);

    assign lane_write[lane] = '0;
    assign lane_state[lane].locked = locked;
    assign lane_state[lane].in_frame = state_q == RX_RECEIVE;
    assign lane_state[lane].held = in_use_q;
  end

  fsy_aligner u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_q),
      .lane_write_i  (lane_write),
      .lane_event_i  (lane_event_q),
      .lane_state_i  (lane_state),
      .buffer_taken_o(buffer_taken),
      .buffer_free_o (buffer_free),
      .cfg_i         (cfg_i),
      .calo_cfg_i    ('0),
      .table_bank_i  (table_bank_i),
      .mask_bank_i   (mask_bank_i),
      .release_o     (released),
      .ctl_o         (ctl),
      .info_o        (info),
      .raw_o         (raw),
      .late_o        (late),
      .skewed_o      (skewed),
      .misaligned_o  (misaligned),
      .discarded_o   (discarded)
  );

  // Show that the environment reaches every outcome
  for (genvar lane = 0; lane < ACTIVE_LANES; lane++) begin : g_cover_lane
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        cover (late[lane]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (released);
      cover (discarded);
      cover (skewed != '0);
      cover (misaligned != '0);
    end
  end

endmodule
