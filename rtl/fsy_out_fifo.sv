// Output FIFO

`include "fsy_assert.svh"

module fsy_out_fifo
  import fsy_pkg::*;
#(
    parameter  int unsigned FRAMES   = FIFO_FRAMES,
    localparam int unsigned BEATS    = FRAMES * FIFO_BEATS_PER_SLOT,
    localparam int unsigned FRAMES_W = $clog2(FRAMES + 1),
    localparam int unsigned ADDR_W   = $clog2(BEATS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Formatter
    input logic  beat_valid_i,
    input beat_t beat_i,

    // AXI4-Stream master
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic   [BEAT_BITS-1:0] m_axis_tdata_o,
    output tuser_t                 m_axis_tuser_o,
    output logic                   m_axis_tlast_o,

    // Occupancy and counter pulses
    output logic [FRAMES_W-1:0] frames_o,
    output logic                dropped_o,
    output logic                merge_o,
    output logic                sec_o,
    output logic                ded_o,
    output logic [  ADDR_W-1:0] ded_addr_o,
    output logic                frame_sent_o,
    output logic                track_sent_o
);

  assign m_axis_tvalid_o = 1'b0;
  assign m_axis_tdata_o = '0;
  assign m_axis_tuser_o = '0;
  assign m_axis_tlast_o = 1'b0;
  assign frames_o = '0;
  assign dropped_o = 1'b0;
  assign merge_o = 1'b0;
  assign sec_o = 1'b0;
  assign ded_o = 1'b0;
  assign ded_addr_o = '0;
  assign frame_sent_o = 1'b0;
  assign track_sent_o = 1'b0;

endmodule
