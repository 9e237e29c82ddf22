// Output FIFO order checker

`include "fsy_assert.svh"

module fsy_out_fifo_order
  import fsy_pkg::*;
#(
    parameter  int unsigned FRAMES   = FIFO_FRAMES,
    localparam int unsigned FRAMES_W = $clog2(FRAMES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Input frame numbers run on without a break
    input logic enable_i,

    input logic  beat_valid_i,
    input beat_t beat_i,

    input logic                   m_axis_tvalid_i,
    input logic                   m_axis_tready_i,
    input logic   [BEAT_BITS-1:0] m_axis_tdata_i,
    input tuser_t                 m_axis_tuser_i,
    input logic                   m_axis_tlast_i,

    input logic [FRAMES_W-1:0] frames_i
);

  localparam int unsigned HELD_W = BEAT_BITS + TUSER_W + 1;

  logic in_packet_q;
  logic out_packet_q;
  logic known_q;
  logic [FRAME_W-1:0] expected_q;
  logic stall_q;
  logic [HELD_W-1:0] held_q;
  logic input_first;
  logic [FRAME_W-1:0] input_number;
  logic transfer;
  logic output_first;
  logic output_gap;
  gap_record_t output_record;
  logic checked;

  // Number of the first packet after reset
  assign input_first = beat_valid_i && !in_packet_q;
  assign input_number = beat_i.data[FRAME_W-1:0];

  // Every record that starts a packet continues the numbers
  assign transfer = m_axis_tvalid_i && m_axis_tready_i;
  assign output_first = transfer && !out_packet_q;
  assign output_gap = m_axis_tuser_i.kind inside {REC_GAP_FIFO, REC_GAP_INPUT};
  assign output_record = m_axis_tdata_i;
  assign checked = enable_i && known_q && output_first && !m_axis_tuser_i.ecc_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      out_packet_q <= 1'b0;
      known_q <= 1'b0;
      expected_q <= '0;
      stall_q <= 1'b0;
    end else begin
      if (beat_valid_i) begin
        in_packet_q <= !beat_i.last;
      end
      if (transfer) begin
        out_packet_q <= !m_axis_tlast_i;
      end
      if (input_first && !known_q) begin
        known_q <= 1'b1;
        expected_q <= input_number;
      end
      if (known_q && output_first) begin
        expected_q <= output_gap ? output_record.last + 1'b1 : m_axis_tdata_i[FRAME_W-1:0] + 1'b1;
      end
      stall_q <= m_axis_tvalid_i && !m_axis_tready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_q <= {m_axis_tdata_i, m_axis_tuser_i, m_axis_tlast_i};
  end

  // Properties
  logic frame_order;
  logic gap_order;
  logic beat_held;
  logic frames_bound;

  assign frame_order = !(checked && !output_gap) || m_axis_tdata_i[FRAME_W-1:0] == expected_q;
  assign gap_order = !(checked && output_gap) || output_record.first == expected_q;
  assign beat_held = !stall_q ||
      (m_axis_tvalid_i && {m_axis_tdata_i, m_axis_tuser_i, m_axis_tlast_i} == held_q);
  assign frames_bound = frames_i <= FRAMES_W'(FRAMES);

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FrameOrder : assert (frame_order);
      GapOrder : assert (gap_order);
      BeatHeld : assert (beat_held);
      FramesBound : assert (frames_bound);
    end
  end
`else
  `FSY_ASSERT(FrameOrder, frame_order, clk_i, rst_ni)
  `FSY_ASSERT(GapOrder, gap_order, clk_i, rst_ni)
  `FSY_ASSERT(BeatHeld, beat_held, clk_i, rst_ni)
  `FSY_ASSERT(FramesBound, frames_bound, clk_i, rst_ni)
`endif

endmodule
