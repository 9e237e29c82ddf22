// Segment sharing receive port

`include "fsy_assert.svh"

module fsy_share_rx
  import fsy_pkg::*;
  import fsy_share_pkg::*;
#(
    parameter int unsigned EDGE = EDGE_LOWER
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  logic          [BEAT_BITS-1:0] data_i,
    input  logic                          deadline_i,
    input  frame_ctl_t                    deadline_ctl_i,
    input  logic          [  FRAME_W-1:0] deadline_frame_i,
    output logic                          halo_valid_o,
    output frame_ctl_t                    halo_ctl_o,
    output halo_t                         halo_o,
    output share_events_t                 events_o
);

  // A packet is judged two cycles after its last beat is at the port. The send unit strobes the
  // deadline one cycle after the specification's deadline and the strobe is registered here, so a
  // packet whose last beat arrives in the deadline cycle is judged with the deadline and is used.

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned PAST = 2;
  localparam int unsigned MARKER_W = 16;
  localparam int unsigned MARKER_LOW = 48;
  localparam int unsigned LANE_OK_LOW = 44;
  localparam int unsigned EDGE_BIT = 40;
  localparam logic EXPECTED_EDGE = EDGE == EDGE_LOWER;

  typedef enum logic [1:0] {
    EXPECT_HEADER,
    EXPECT_BAND,
    EXPECT_LAST
  } frame_state_e;

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [BAND_SOURCES-1:0] lane_ok;
    band_t band;
  } packet_t;

  // Input registers
  logic                             in_valid_q;
  logic          [   BEAT_BITS-1:0] in_data_q;
  logic                             deadline_q;
  frame_ctl_t                       deadline_ctl_q;
  logic          [     FRAME_W-1:0] deadline_frame_q;

  // Framing and CRC
  frame_state_e                     state_d;
  frame_state_e                     state_q;
  logic          [       CRC_W-1:0] crc_header;
  logic          [       CRC_W-1:0] crc_band;
  logic          [       CRC_W-1:0] crc_last;
  logic          [       CRC_W-1:0] crc_q;
  logic                             header_good;
  logic                             take_header;
  logic                             take_band;
  logic                             good_d;
  logic                             bad_d;
  logic          [     FRAME_W-1:0] head_frame_q;
  logic          [BAND_SOURCES-1:0] head_lane_ok_q;
  logic          [   BEAT_BITS-1:0] band_low_q;

  // Judged packet
  logic                             packet_valid_q;
  logic                             bad_q;
  packet_t                          packet_q;

  // Packet buffers and past deadlines
  logic          [     BUFFERS-1:0] buffer_valid_d;
  logic          [     BUFFERS-1:0] buffer_valid_q;
  logic          [     BUFFERS-1:0] buffer_seen_d;
  logic          [     BUFFERS-1:0] buffer_seen_q;
  packet_t       [     BUFFERS-1:0] buffer_q;
  logic                             older_q;
  logic          [        PAST-1:0] past_valid_q;
  logic          [     FRAME_W-1:0] past_frame_q     [PAST];
  logic                             bad_since_q;

  // Arrival
  logic                             late_d;
  logic                             late_q;
  logic                             late;
  logic                             accept;
  logic          [     BUFFERS-1:0] same_d;
  logic          [     BUFFERS-1:0] same_q;
  logic                             target;
  logic                             replace;
  logic          [     BUFFERS-1:0] write;
  logic          [     BUFFERS-1:0] held;

  // Deadline
  logic                             receive;
  logic          [     BUFFERS-1:0] match;
  logic          [     BUFFERS-1:0] hit_held;
  logic                             hit_new;
  logic                             used;
  packet_t                          chosen;
  halo_t                            halo_d;

  // Outputs
  logic                             halo_valid_q;
  frame_ctl_t                       halo_ctl_q;
  halo_t                            halo_q;
  logic                             halo_used_q;
  logic          [     FRAME_W-1:0] halo_frame_q;
  share_events_t                    events_d;
  share_events_t                    events_q;

  // Register the port and the deadline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q       <= 1'b0;
      in_data_q        <= '0;
      deadline_q       <= 1'b0;
      deadline_ctl_q   <= '0;
      deadline_frame_q <= '0;
    end else begin
      in_valid_q       <= valid_i;
      in_data_q        <= data_i;
      deadline_q       <= deadline_i;
      deadline_ctl_q   <= deadline_ctl_i;
      deadline_frame_q <= deadline_frame_i;
    end
  end

  // Check the header, the beat sequence and the CRC
  assign header_good = in_data_q[MARKER_LOW+:MARKER_W] == SHARE_MARKER &&
      in_data_q[EDGE_BIT] == EXPECTED_EDGE;

  // Sum the part of each beat into the CRC, which the register's linearity allows, so that no
  // cycle has more than one beat's terms
  assign crc_header = CRC_START ^ crc_part(MESSAGE_W'(in_data_q));
  assign crc_band = crc_q ^ crc_part({{CRC_W{1'b0}}, in_data_q, {BEAT_BITS{1'b0}}});
  assign crc_last = crc_q ^ crc_part({in_data_q[CRC_W-1:0], {2 * BEAT_BITS{1'b0}}});
  assign take_header = state_q == EXPECT_HEADER && in_valid_q && header_good;
  assign take_band = state_q == EXPECT_BAND && in_valid_q;

  always_comb begin
    state_d = state_q;
    good_d  = 1'b0;
    bad_d   = 1'b0;
    case (state_q)
      EXPECT_HEADER: begin
        if (in_valid_q) begin
          if (header_good) begin
            state_d = EXPECT_BAND;
          end else begin
            bad_d = 1'b1;
          end
        end
      end
      EXPECT_BAND: begin
        if (in_valid_q) begin
          state_d = EXPECT_LAST;
        end else begin
          state_d = EXPECT_HEADER;
          bad_d   = 1'b1;
        end
      end
      EXPECT_LAST: begin
        state_d = EXPECT_HEADER;
        if (in_valid_q && ~crc_last == in_data_q[BEAT_BITS-1:CRC_W]) begin
          good_d = 1'b1;
        end else begin
          bad_d = 1'b1;
        end
      end
      default: begin
        state_d = EXPECT_HEADER;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= EXPECT_HEADER;
      packet_valid_q <= 1'b0;
      bad_q          <= 1'b0;
    end else begin
      state_q        <= state_d;
      packet_valid_q <= good_d;
      bad_q          <= bad_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_header) begin
      head_frame_q   <= in_data_q[FRAME_W-1:0];
      head_lane_ok_q <= in_data_q[LANE_OK_LOW+:BAND_SOURCES];
      crc_q          <= crc_header;
    end
    if (take_band) begin
      band_low_q <= in_data_q;
      crc_q      <= crc_band;
    end
    if (state_q == EXPECT_LAST) begin
      packet_q.frame   <= head_frame_q;
      packet_q.lane_ok <= head_lane_ok_q;
      packet_q.band    <= {in_data_q[BAND_BITS-BEAT_BITS-1:0], band_low_q};
    end
  end

  // Compare the next packet's number a cycle ahead, with the past deadlines and the buffers as
  // they will be when it is placed
  always_comb begin
    late_d = 1'b0;
    if (deadline_q) begin
      late_d = head_frame_q == deadline_frame_q ||
          past_valid_q[0] && head_frame_q == past_frame_q[0];
    end else begin
      for (int d = 0; d < PAST; d++) begin
        late_d |= past_valid_q[d] && head_frame_q == past_frame_q[d];
      end
    end
    for (int b = 0; b < BUFFERS; b++) begin
      same_d[b] = buffer_valid_d[b] && (write[b] ? head_frame_q == packet_q.frame :
          head_frame_q == buffer_q[b].frame);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= 1'b0;
      same_q <= '0;
    end else begin
      late_q <= late_d;
      same_q <= same_d;
    end
  end

  // Find the deadline's packet among the buffers and the arrival
  assign receive = deadline_ctl_q.cfg.share.receive[EDGE];

  always_comb begin
    late   = packet_valid_q && late_q;
    accept = packet_valid_q && !late_q;
    for (int b = 0; b < BUFFERS; b++) begin
      match[b] = buffer_valid_q[b] && buffer_q[b].frame == deadline_frame_q;
    end
    hit_new = deadline_q && accept && packet_q.frame == deadline_frame_q;
    for (int b = 0; b < BUFFERS; b++) begin
      hit_held[b] = deadline_q && match[b] && !hit_new;
    end
    used = hit_new || |hit_held;
  end

  // Place a good arrival that the deadline does not use at once
  // With both buffers full, an arrival in a deadline cycle takes the buffer of the packet that
  // the deadline uses. That packet is still read for the halo in this cycle, so nothing is lost.
  always_comb begin
    replace = 1'b1;
    if (same_q[0]) begin
      target = 1'b0;
    end else if (same_q[1]) begin
      target = 1'b1;
    end else if (buffer_valid_q != '1) begin
      target  = buffer_valid_q[0];
      replace = 1'b0;
    end else if (deadline_q && |match) begin
      target  = match[1];
      replace = 1'b0;
    end else begin
      target = older_q;
    end
    for (int b = 0; b < BUFFERS; b++) begin
      write[b] = accept && !hit_new && target == b[0];
      held[b]  = buffer_valid_q[b] && !write[b];
    end
  end

  // Take the frame's packet at its deadline
  always_comb begin
    chosen = hit_new ? packet_q : match[1] ? buffer_q[1] : buffer_q[0];

    halo_d = '0;
    if (receive) begin
      if (used) begin
        halo_d.present  = 1'b1;
        halo_d.complete = &chosen.lane_ok;
        halo_d.cause    = &chosen.lane_ok ? HALO_NONE : HALO_DEGRADED;
        halo_d.band     = chosen.band;
      end else begin
        halo_d.cause = bad_since_q || bad_q ? HALO_BAD : HALO_MISSING;
      end
    end
  end

  // Free the deadline's packet and every packet at its second deadline, which for a packet placed
  // in a deadline cycle is the next one. A stored copy of an arrival used at once goes too.
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      buffer_valid_d[b] = buffer_valid_q[b];
      buffer_seen_d[b]  = buffer_seen_q[b];
      if (write[b]) begin
        buffer_valid_d[b] = 1'b1;
        buffer_seen_d[b]  = deadline_q;
      end else if (held[b] && deadline_q) begin
        buffer_valid_d[b] = !(match[b] || buffer_seen_q[b]);
        buffer_seen_d[b]  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= '0;
      buffer_seen_q  <= '0;
      older_q        <= 1'b0;
      past_valid_q   <= '0;
      bad_since_q    <= 1'b0;
    end else begin
      buffer_valid_q <= buffer_valid_d;
      buffer_seen_q  <= buffer_seen_d;
      if (|write) begin
        older_q <= !target;
      end
      if (deadline_q) begin
        past_valid_q <= {past_valid_q[0], 1'b1};
        bad_since_q  <= 1'b0;
      end else if (bad_q) begin
        bad_since_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (write[b]) begin
        buffer_q[b] <= packet_q;
      end
    end
    if (deadline_q) begin
      past_frame_q[1] <= past_frame_q[0];
      past_frame_q[0] <= deadline_frame_q;
    end
  end

  // Hold the halo until the next deadline and count the events
  always_comb begin
    events_d          = '0;
    events_d.good     = accept;
    events_d.bad      = bad_q;
    events_d.late     = late;
    events_d.replaced = |write && replace;
    events_d.missing  = deadline_q && receive && !used;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halo_valid_q <= 1'b0;
      halo_ctl_q   <= '0;
      halo_q       <= '0;
      halo_used_q  <= 1'b0;
      events_q     <= '0;
    end else begin
      halo_valid_q <= deadline_q;
      if (deadline_q) begin
        halo_ctl_q  <= deadline_ctl_q;
        halo_q      <= halo_d;
        halo_used_q <= used;
      end
      events_q <= events_d;
    end
  end

  // Keep the taken packet's number for the checks
  always_ff @(posedge clk_i) begin
    if (deadline_q) begin
      halo_frame_q <= chosen.frame;
    end
  end

  assign halo_valid_o = halo_valid_q;
  assign halo_ctl_o   = halo_ctl_q;
  assign halo_o       = halo_q;
  assign events_o     = events_q;

  // Check the buffers and the deadlines
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer_checks
    `FSY_ASSERT(FreedAtSecondDeadline,
                deadline_q && held[b] && buffer_seen_q[b] |=> !buffer_valid_q[b], clk_i, rst_ni)
  end
  `FSY_ASSERT(DeadlineSpacing, deadline_q |=> !deadline_q [* RELEASE_FLOOR - 1], clk_i, rst_ni)
  `FSY_ASSERT(OnePacketPerDeadline, $onehot0({hit_new, hit_held}), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(SameNumberTwice,
                    buffer_valid_q == '1 && buffer_q[0].frame == buffer_q[1].frame, clk_i, rst_ni)
  `FSY_ASSERT(HaloCarriesFrame, deadline_q |=> !halo_used_q || halo_frame_q == $past
                                (deadline_frame_q), clk_i, rst_ni)
  `FSY_ASSERT(
      HaloPresentIfUsed,
      halo_valid_q |-> halo_q.present == (halo_used_q && halo_ctl_q.cfg.share.receive[EDGE]),
      clk_i, rst_ni)
  `FSY_COVER(PacketReplaced, events_q.replaced, clk_i, rst_ni)
  `FSY_COVER(PacketLate, events_q.late, clk_i, rst_ni)
  `FSY_COVER(HaloFromArrival, deadline_q && hit_new, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(ControlKnown, {valid_i, deadline_i}, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {halo_valid_o, halo_ctl_o, halo_o, events_o}, clk_i, rst_ni)

endmodule
