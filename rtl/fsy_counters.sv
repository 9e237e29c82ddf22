// Event counters

`include "fsy_assert.svh"

module fsy_counters
  import fsy_pkg::*;
  import fsy_reg_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  count_events_t                                 events_i,
    input  logic                                          clear_i,
    output logic          [COUNTERS-1:0][AXIL_DATA_W-1:0] counters_o
);

  localparam int unsigned INC_W = 4;

  logic [COUNTERS-1:0][INC_W-1:0] counter_inc;
  logic [COUNTERS-1:0][INC_W-1:0] inc_q;

  // Map the events to counters
  always_comb begin
    counter_inc = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      counter_inc[LANE_COUNTERS*lane+LANE_CNT_CRC] = INC_W'(events_i.lane_crc[lane]);
      counter_inc[LANE_COUNTERS*lane+LANE_CNT_TIMEOUT] = INC_W'(events_i.lane_timeout[lane]);
      counter_inc[LANE_COUNTERS*lane+LANE_CNT_SEQUENCE] = INC_W'(events_i.lane_seq[lane]);
      counter_inc[LANE_COUNTERS*lane+LANE_CNT_CADENCE] = INC_W'(events_i.lane_cadence[lane]);
      counter_inc[LANE_COUNTERS*lane+LANE_CNT_OVERRUN] = INC_W'(events_i.lane_overrun[lane]);
      counter_inc[LANE_COUNTERS*lane+LANE_CNT_LATE] = INC_W'(events_i.lane_late[lane]);
      counter_inc[LANE_COUNTERS*lane+LANE_CNT_SKEWED] = INC_W'(events_i.lane_skewed[lane]);
      counter_inc[LANE_COUNTERS*lane+LANE_CNT_MISALIGNED] = INC_W'(events_i.lane_misaligned[lane]);
    end
    counter_inc[CALO_LANE_FIRST+LANE_CNT_CRC] = INC_W'(events_i.calo_crc);
    counter_inc[CALO_LANE_FIRST+LANE_CNT_TIMEOUT] = INC_W'(events_i.calo_timeout);
    counter_inc[CALO_LANE_FIRST+LANE_CNT_SEQUENCE] = INC_W'(events_i.calo_seq);
    counter_inc[CALO_LANE_FIRST+LANE_CNT_CADENCE] = INC_W'(events_i.calo_cadence);
    counter_inc[SECTOR_FIRST+CNT_FRAMES_RELEASED] = INC_W'(events_i.released);
    counter_inc[SECTOR_FIRST+CNT_FRAMES_DISCARDED] = INC_W'(events_i.discarded);
    counter_inc[SECTOR_FIRST+CNT_INPUT_GAPS] = INC_W'(events_i.input_gap);
    counter_inc[SECTOR_FIRST+CNT_RESTARTS] = INC_W'(events_i.restart);
    counter_inc[SECTOR_FIRST+CNT_FIFO_DROPPED] = INC_W'(events_i.fifo_dropped);
    counter_inc[SECTOR_FIRST+CNT_GAP_MERGES] = INC_W'(events_i.gap_merge);
    counter_inc[SECTOR_FIRST+CNT_REGION_OVERFLOWS] = INC_W'(events_i.region_overflow);
    counter_inc[SECTOR_FIRST+CNT_TRACK_OVERFLOWS] = INC_W'(events_i.track_overflow);
    counter_inc[SECTOR_FIRST+CNT_ROAD_SEC] = events_i.road_sec;
    counter_inc[SECTOR_FIRST+CNT_ROAD_DED] = events_i.road_ded;
    counter_inc[SECTOR_FIRST+CNT_COEF_SEC] = events_i.coef_sec;
    counter_inc[SECTOR_FIRST+CNT_COEF_DED] = events_i.coef_ded;
    counter_inc[SECTOR_FIRST+CNT_FIFO_SEC] = INC_W'(events_i.fifo_sec);
    counter_inc[SECTOR_FIRST+CNT_FIFO_DED] = INC_W'(events_i.fifo_ded);
    counter_inc[SECTOR_FIRST+CNT_SPY_SEC] = INC_W'(events_i.spy_sec);
    counter_inc[SECTOR_FIRST+CNT_SPY_DED] = INC_W'(events_i.spy_ded);
    counter_inc[SECTOR_FIRST+CNT_SCRUB_SEC] = INC_W'(events_i.scrub_sec);
    counter_inc[SECTOR_FIRST+CNT_SCRUB_DED] = INC_W'(events_i.scrub_ded);
    counter_inc[SECTOR_FIRST+CNT_LATE_FRAMES] = INC_W'(events_i.late_frame);
    counter_inc[SECTOR_FIRST+CNT_FRAMES_SENT] = INC_W'(events_i.frame_sent);
    counter_inc[SECTOR_FIRST+CNT_TRACKS_SENT] = INC_W'(events_i.track_sent);
    counter_inc[SECTOR_FIRST+CNT_UNION_FRAMES] = INC_W'(events_i.union_formed);
    counter_inc[SECTOR_FIRST+CNT_UNION_MISSES] = INC_W'(events_i.union_missed);
    counter_inc[SECTOR_FIRST+CNT_REPEATS] = events_i.repeats;
    counter_inc[SECTOR_FIRST+CNT_POLAR_SEC] = INC_W'(events_i.polar_sec);
    counter_inc[SECTOR_FIRST+CNT_POLAR_DED] = INC_W'(events_i.polar_ded);
    counter_inc[SECTOR_FIRST+CNT_CALO_ABSENT] = INC_W'(events_i.calo_absent);
    counter_inc[SECTOR_FIRST+CNT_CALO_LATE] = INC_W'(events_i.calo_late);
    counter_inc[SECTOR_FIRST+CNT_CALO_REPLACED] = INC_W'(events_i.calo_replaced);
    counter_inc[SECTOR_FIRST+CNT_TRACKS_MATCHED] = INC_W'(events_i.track_matched);
    for (int edge_index = 0; edge_index < EDGES; edge_index++) begin
      counter_inc[SHARE_FIRST+SHARE_COUNTERS*edge_index+SHARE_CNT_GOOD] =
          INC_W'(events_i.share[edge_index].good);
      counter_inc[SHARE_FIRST+SHARE_COUNTERS*edge_index+SHARE_CNT_BAD] =
          INC_W'(events_i.share[edge_index].bad);
      counter_inc[SHARE_FIRST+SHARE_COUNTERS*edge_index+SHARE_CNT_LATE] =
          INC_W'(events_i.share[edge_index].late);
      counter_inc[SHARE_FIRST+SHARE_COUNTERS*edge_index+SHARE_CNT_MISSING] =
          INC_W'(events_i.share[edge_index].missing);
      counter_inc[SHARE_FIRST+SHARE_COUNTERS*edge_index+SHARE_CNT_REPLACED] =
          INC_W'(events_i.share[edge_index].replaced);
    end
  end

  // Register the increments beside the counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      inc_q <= counter_inc;
    end
  end

  // Count, saturating, with the clear winning
  // The increment is at most 15, so only a counter within 15 of the top can saturate. Split the add
  // at the increment's width so that the saturation test waits on a 4-bit carry, not a 32-bit one.
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    logic [INC_W:0] low_sum;
    logic [AXIL_DATA_W-INC_W-1:0] high_sum;
    logic near_top;

    assign low_sum = {1'b0, counters_o[index][INC_W-1:0]} + {1'b0, inc_q[index]};
    assign high_sum = counters_o[index][AXIL_DATA_W-1:INC_W] + (AXIL_DATA_W - INC_W)'(low_sum[INC_W]);
    assign near_top = &counters_o[index][AXIL_DATA_W-1:INC_W];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counters_o[index] <= '0;
      end else if (clear_i) begin
        counters_o[index] <= '0;
      end else if (inc_q[index] != '0) begin
        counters_o[index] <= near_top && low_sum[INC_W] ? '1 : {high_sum, low_sum[INC_W-1:0]};
      end
    end

    `FSY_ASSERT(CounterNeverWraps, counters_o[index] == '1 && !clear_i |=> counters_o[index] == '1,
                clk_i, rst_ni)
  end

  // Count each refinement table event once
  `FSY_ASSERT(PolarSecCounted, events_i.polar_sec |=> inc_q[SECTOR_FIRST+CNT_POLAR_SEC] == 1,
              clk_i, rst_ni)
  `FSY_ASSERT(PolarDedCounted, events_i.polar_ded |=> inc_q[SECTOR_FIRST+CNT_POLAR_DED] == 1,
              clk_i, rst_ni)

  `FSY_ASSERT(TrackMatchCounted,
              events_i.track_matched |=> inc_q[SECTOR_FIRST+CNT_TRACKS_MATCHED] == 1, clk_i, rst_ni)

endmodule
