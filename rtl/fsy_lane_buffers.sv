// Lane frame buffers and raw frame register

`include "fsy_assert.svh"

module fsy_lane_buffers
  import fsy_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  lane_write_t [LANES-1:0]                    write_i,
    input  lane_event_t [LANES-1:0]                    event_i,
    input  logic                                       load_i,
    input  logic        [LANES-1:0][LANE_BUFFER_W-1:0] select_i,
    input  logic        [LANES-1:0]                    keep_i,
    output sl_plane_t   [LANES-1:0]                    raw_o,
    output entry_list_t [LANES-1:0]                    entries_o
);

  localparam int unsigned BUFFERS = LANE_BUFFERS;

  typedef logic [BUFFER_BEATS-1:0][BEAT_BITS-1:0] beats_t;
  typedef logic [TIME_BEATS_MAX-1:0][BEAT_BITS-1:0] time_beats_t;

  beats_t      [LANES-1:0][     BUFFERS-1:0]                   buffer_q;
  logic        [LANES-1:0][     BUFFERS-1:0][TIME_BEATS_W-1:0] time_beats_q;
  logic        [LANES-1:0][TIME_BEATS_W-1:0]                   selected_time;
  sl_plane_t   [LANES-1:0]                                     raw_d;
  sl_plane_t   [LANES-1:0]                                     raw_q;
  time_beats_t [LANES-1:0]                                     entry_beats;
  entry_list_t [LANES-1:0]                                     entries_d;
  entry_list_t [LANES-1:0]                                     entries_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    // Write hit and time beats
    always_ff @(posedge clk_i) begin
      if (write_i[lane].we) begin
        buffer_q[lane][write_i[lane].buffer][write_i[lane].beat] <= write_i[lane].data;
      end
    end

    // Keep each buffer's time beat count from its completion
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        time_beats_q[lane] <= '0;
      end else if (event_i[lane].kind == LANE_EV_DONE) begin
        time_beats_q[lane][event_i[lane].buffer] <= event_i[lane].time_beats;
      end
    end

    // Copy the taken buffer, or zeros for a lane without data
    always_comb begin
      raw_d[lane] = '0;
      entry_beats[lane] = '0;
      selected_time[lane] = '0;
      for (int b = 0; b < BUFFERS; b++) begin
        if (keep_i[lane] && select_i[lane] == LANE_BUFFER_W'(b)) begin
          raw_d[lane] = sl_plane_t'(buffer_q[lane][b][HIT_BEATS-1:0]);
          entry_beats[lane] = buffer_q[lane][b][BUFFER_BEATS-1:HIT_BEATS];
          selected_time[lane] = time_beats_q[lane][b];
        end
      end

      // Clear the places of time beats the frame did not send, whatever an earlier frame left
      for (int j = 0; j < TIME_BEATS_MAX; j++) begin
        if (TIME_BEATS_W'(j) >= selected_time[lane]) begin
          entry_beats[lane][j] = '0;
        end
      end
    end

    assign entries_d[lane] = entry_list_t'(entry_beats[lane]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_q[lane] <= '0;
        entries_q[lane] <= '0;
      end else if (load_i) begin
        raw_q[lane] <= raw_d[lane];
        entries_q[lane] <= entries_d[lane];
      end
    end

    `FSY_ASSERT(BeatInRange, write_i[lane].we |-> 32'(write_i[lane].beat) < BUFFER_BEATS, clk_i,
                rst_ni)
    `FSY_ASSERT(
        DoneTimeInRange,
        event_i[lane].kind == LANE_EV_DONE |-> 32'(event_i[lane].time_beats) <= TIME_BEATS_MAX,
        clk_i, rst_ni)

    for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
      `FSY_ASSERT(TimeInRange, 32'(time_beats_q[lane][b]) <= TIME_BEATS_MAX, clk_i, rst_ni)
    end

    // Check that places from 4T up, and every place of a dropped lane, leave as zero
    for (genvar j = 0; j < TIME_BEATS_MAX; j++) begin : g_time_beat
      `FSY_ASSERT(UnsentPlacesZero,
                  load_i && (!keep_i[lane] || TIME_BEATS_W'(j) >= selected_time[lane]) |=>
                      entries_q[lane][ENTRIES_PER_BEAT*j+:ENTRIES_PER_BEAT] == '0,
                  clk_i, rst_ni)
    end

  end

  assign raw_o = raw_q;
  assign entries_o = entries_q;

  `FSY_ASSERT_KNOWN(LoadKnown, load_i, clk_i, rst_ni)

endmodule
