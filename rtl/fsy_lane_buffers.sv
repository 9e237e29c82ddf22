// Lane frame buffers and raw frame register

`include "fsy_assert.svh"

module fsy_lane_buffers
  import fsy_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  lane_write_t [LANES-1:0]                    write_i,
    input  logic                                       load_i,
    input  logic        [LANES-1:0][LANE_BUFFER_W-1:0] select_i,
    input  logic        [LANES-1:0]                    keep_i,
    output sl_plane_t   [LANES-1:0]                    raw_o
);

  localparam int unsigned BUFFERS = LANE_BUFFERS;

  typedef logic [HIT_BEATS-1:0][BEAT_BITS-1:0] beats_t;

  beats_t    [LANES-1:0][BUFFERS-1:0] buffer_q;
  sl_plane_t [LANES-1:0]              raw_d;
  sl_plane_t [LANES-1:0]              raw_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    // Write hit beats
    always_ff @(posedge clk_i) begin
      if (write_i[lane].we) begin
        buffer_q[lane][write_i[lane].buffer][write_i[lane].beat] <= write_i[lane].data;
      end
    end

    // Copy the taken buffer, or zeros for a lane without data
    always_comb begin
      raw_d[lane] = '0;
      for (int b = 0; b < BUFFERS; b++) begin
        if (keep_i[lane] && select_i[lane] == LANE_BUFFER_W'(b)) begin
          raw_d[lane] = sl_plane_t'(buffer_q[lane][b]);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raw_q[lane] <= '0;
      end else if (load_i) begin
        raw_q[lane] <= raw_d[lane];
      end
    end

    `FSY_ASSERT(BeatInRange, write_i[lane].we |-> 32'(write_i[lane].beat) < HIT_BEATS, clk_i,
                rst_ni)

  end

  assign raw_o = raw_q;

  `FSY_ASSERT_KNOWN(LoadKnown, load_i, clk_i, rst_ni)

endmodule
