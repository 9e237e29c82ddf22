// Segment sharing send unit

`include "fsy_assert.svh"

module fsy_share_tx
  import fsy_pkg::*;
  import fsy_share_pkg::*;
#(
    localparam int unsigned SOURCE_FIRST = SUPERLAYERS - BAND_SOURCES,
    localparam int unsigned STEP_W = 5
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        release_i,
    input  frame_ctl_t                  release_ctl_i,
    input  frame_info_t                 release_info_i,
    input  logic                        window_start_i,
    input  frame_ctl_t                  window_ctl_i,
    input  logic        [    LANES-1:0] lane_ok_i,
    input  logic                        pair_done_i,
    input  frame_ctl_t                  pair_ctl_i,
    input  band_cells_t                 band_cells_i,
    output logic                        lower_valid_o,
    output logic        [BEAT_BITS-1:0] lower_data_o,
    output logic                        upper_valid_o,
    output logic        [BEAT_BITS-1:0] upper_data_o,
    output logic                        deadline_o,
    output frame_ctl_t                  deadline_ctl_o,
    output logic        [  FRAME_W-1:0] deadline_frame_o
);

  // Steps count from the pairers' done. A beat or strobe loaded at step k is on its port at step
  // k + 1. Each receive port registers the deadline strobe and shows the frame's halo in the cycle
  // after, two cycles after the strobe.
  localparam int unsigned HEADER_STEP = SEND_LAST_STEP - SHARE_BEATS;
  localparam int unsigned BAND_STEP = HEADER_STEP + 1;
  localparam int unsigned LAST_STEP = HEADER_STEP + 2;
  localparam int unsigned DEADLINE_STEP = HALO_STEP - 3;
  localparam int unsigned MARKER_LOW = 48;
  localparam int unsigned LANE_OK_LOW = 44;
  localparam int unsigned EDGE_BIT = 40;
  localparam logic [STEP_W-1:0] STEP_LAST = STEP_W'(DEADLINE_STEP);

  // Frame table, by slot
  logic       [     FRAME_W-1:0] frame_q          [SLOTS];
  logic       [BAND_SOURCES-1:0] lane_ok_q        [SLOTS];

  // Schedule
  logic                          running_q;
  logic       [      STEP_W-1:0] step_q;
  logic       [      STEP_W-1:0] step;
  logic                          active;

  // Packet of each edge
  logic       [     FRAME_W-1:0] frame;
  logic       [BAND_SOURCES-1:0] lane_ok;
  band_t      [       EDGES-1:0] band;
  logic       [   BAND_BITS-1:0] band_bits        [EDGES];
  logic       [   BEAT_BITS-1:0] header           [EDGES];
  logic       [   BEAT_BITS-1:0] header_q         [EDGES];
  logic       [   BAND_BITS-1:0] band_q           [EDGES];
  logic       [       CRC_W-1:0] crc_d            [EDGES];
  logic       [       CRC_W-1:0] crc_q            [EDGES];

  // Send ports
  logic                          send;
  logic       [       EDGES-1:0] valid_d;
  logic       [       EDGES-1:0] valid_q;
  logic       [   BEAT_BITS-1:0] data_d           [EDGES];
  logic       [   BEAT_BITS-1:0] data_q           [EDGES];

  // Deadline
  logic                          deadline_q;
  frame_ctl_t                    deadline_ctl_q;
  logic       [     FRAME_W-1:0] deadline_frame_q;

  // Keep each released frame's number
  always_ff @(posedge clk_i) begin
    if (release_i) begin
      frame_q[release_ctl_i.slot] <= release_info_i.frame;
    end
  end

  // Keep the source lane-OK bits of the frame's hit window, which cover both frames of a union
  always_ff @(posedge clk_i) begin
    if (window_start_i) begin
      lane_ok_q[window_ctl_i.slot] <= lane_ok_i[SOURCE_FIRST+:BAND_SOURCES];
    end
  end

  // Count the steps from the pairers' done, which holds its outputs until the next one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      step_q    <= '0;
    end else if (pair_done_i) begin
      running_q <= 1'b1;
      step_q    <= STEP_W'(1);
    end else if (running_q) begin
      running_q <= step_q != STEP_LAST;
      step_q    <= step_q + 1'b1;
    end
  end

  assign step   = pair_done_i ? '0 : step_q;
  assign active = pair_done_i || running_q;

  // Take the frame's header fields and the bands of both edges
  assign frame   = frame_q[pair_ctl_i.slot];
  assign lane_ok = lane_ok_q[pair_ctl_i.slot];
  assign send    = pair_ctl_i.cfg.share.send;

  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      for (int r = 0; r < BAND_REGIONS; r++) begin
        for (int j = 0; j < BAND; j++) begin
          band[e][r][j] = '0;
          if (band_cells_i[r][e][2*j].valid) begin
            band[e][r][j] = '{valid: 1'b1, wire_bit: 1'b0, phi: band_cells_i[r][e][2*j].phi};
          end else if (band_cells_i[r][e][2*j+1].valid) begin
            band[e][r][j] = '{valid: 1'b1, wire_bit: 1'b1, phi: band_cells_i[r][e][2*j+1].phi};
          end
        end
      end
      band_bits[e] = band[e];
      header[e] = '0;
      header[e][MARKER_LOW+:16] = SHARE_MARKER;
      header[e][LANE_OK_LOW+:BAND_SOURCES] = lane_ok;
      header[e][EDGE_BIT] = e[0];
      header[e][FRAME_W-1:0] = frame;
    end
  end

  // Keep both packets from the pairers' done
  always_ff @(posedge clk_i) begin
    if (pair_done_i) begin
      header_q <= header;
      band_q   <= band_bits;
    end
  end

  // Form the CRC from the kept packets while the band beat leaves
  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      crc_d[e] = ~(CRC_START ^ crc_part({band_q[e], header_q[e]}));
    end
  end

  always_ff @(posedge clk_i) begin
    if (running_q && step_q == STEP_W'(LAST_STEP - 1)) begin
      crc_q <= crc_d;
    end
  end

  // Load the beats of both packets into the port registers
  always_comb begin
    for (int e = 0; e < EDGES; e++) begin
      valid_d[e] = 1'b0;
      data_d[e]  = '0;
      if (active && send) begin
        if (step == STEP_W'(HEADER_STEP)) begin
          valid_d[e] = 1'b1;
          data_d[e]  = header[e];
        end else if (step == STEP_W'(BAND_STEP)) begin
          valid_d[e] = 1'b1;
          data_d[e]  = band_q[e][BEAT_BITS-1:0];
        end else if (step == STEP_W'(LAST_STEP)) begin
          valid_d[e] = 1'b1;
          data_d[e]  = {crc_q[e], band_q[e][BAND_BITS-1:BEAT_BITS]};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int e = 0; e < EDGES; e++) begin
        data_q[e] <= '0;
      end
    end else begin
      valid_q <= valid_d;
      data_q  <= data_d;
    end
  end

  assign lower_valid_o = valid_q[EDGE_LOWER];
  assign lower_data_o  = data_q[EDGE_LOWER];
  assign upper_valid_o = valid_q[EDGE_UPPER];
  assign upper_data_o  = data_q[EDGE_UPPER];

  // Strobe the deadline of every frame, also one that sends nothing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deadline_q       <= 1'b0;
      deadline_ctl_q   <= '0;
      deadline_frame_q <= '0;
    end else begin
      deadline_q <= running_q && step_q == STEP_LAST;
      if (running_q && step_q == STEP_LAST) begin
        deadline_ctl_q   <= pair_ctl_i;
        deadline_frame_q <= frame;
      end
    end
  end

  assign deadline_o       = deadline_q;
  assign deadline_ctl_o   = deadline_ctl_q;
  assign deadline_frame_o = deadline_frame_q;

  // Unused fields of the release and the hit window
  logic unused_inputs;
  assign unused_inputs = ^{release_ctl_i, release_info_i, window_ctl_i, lane_ok_i};

  // Check the schedule and the beats
  `FSY_ASSERT(PairDoneSpacing, pair_done_i |=> !pair_done_i [* RELEASE_FLOOR - 1], clk_i, rst_ni)
  `FSY_ASSERT(ReleaseSpacing, release_i |=> !release_i [* RELEASE_FLOOR - 1], clk_i, rst_ni)
  `FSY_ASSERT_NEVER(DoneWhileRunning, pair_done_i && running_q, clk_i, rst_ni)
  `FSY_ASSERT(PairCtlHeld, running_q |-> $stable(pair_ctl_i), clk_i, rst_ni)
  `FSY_ASSERT(BeatsConsecutive, $rose(lower_valid_o) |=> lower_valid_o [* 2] ##1 !lower_valid_o,
              clk_i, rst_ni)
  `FSY_ASSERT(PortsTogether, lower_valid_o == upper_valid_o, clk_i, rst_ni)
  `FSY_ASSERT(OnePacketPerDone, $rose(lower_valid_o) |-> $past(pair_done_i, HEADER_STEP + 1)
                                && $past(send, HEADER_STEP + 1), clk_i, rst_ni)
  `FSY_ASSERT(DeadlineAfterDone, pair_done_i |-> ##(DEADLINE_STEP+1) deadline_o, clk_i, rst_ni)
  `FSY_ASSERT(WindowAfterRelease, release_i |=> window_start_i && window_ctl_i.slot == $past
                                  (release_ctl_i.slot), clk_i, rst_ni)
  `FSY_ASSERT(LaneOkAtStart, window_start_i |=> lane_ok_q[$past(window_ctl_i.slot)] == $past
                             (lane_ok_i[SOURCE_FIRST+:BAND_SOURCES]), clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(ControlKnown, {release_i, window_start_i, pair_done_i}, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {lower_valid_o, lower_data_o, upper_valid_o, upper_data_o,
                                   deadline_o, deadline_ctl_o, deadline_frame_o}, clk_i, rst_ni)

endmodule
