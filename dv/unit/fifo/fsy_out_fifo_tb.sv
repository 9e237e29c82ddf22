// Output FIFO unit bench

`include "fsy_assert.svh"

module fsy_out_fifo_tb
  import fsy_pkg::*;
#(
    parameter  int unsigned FRAMES   = FIFO_FRAMES,
    localparam int unsigned BEATS    = FRAMES * FIFO_BEATS_PER_SLOT,
    localparam int unsigned FRAMES_W = $clog2(FRAMES + 1),
    localparam int unsigned ADDR_W   = $clog2(BEATS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Order check on contiguous frame numbers
    input logic check_order_i,

    input logic  beat_valid_i,
    input beat_t beat_i,

    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic   [BEAT_BITS-1:0] m_axis_tdata_o,
    output tuser_t                 m_axis_tuser_o,
    output logic                   m_axis_tlast_o,

    output logic [FRAMES_W-1:0] frames_o,
    output logic                dropped_o,
    output logic                merge_o,
    output logic                sec_o,
    output logic                ded_o,
    output logic [  ADDR_W-1:0] ded_addr_o,
    output logic                frame_sent_o,
    output logic                track_sent_o
);

  logic armed;
  logic rst_n;

  // Hold the FIFO in reset until the testbench first asserts it. Verilator starts from a random
  // clock and reset and can see a clock edge before the testbench drives either.
  initial armed = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  assign rst_n = rst_ni && armed;

  fsy_out_fifo #(
      .FRAMES(FRAMES)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .frames_o       (frames_o),
      .dropped_o      (dropped_o),
      .merge_o        (merge_o),
      .sec_o          (sec_o),
      .ded_o          (ded_o),
      .ded_addr_o     (ded_addr_o),
      .frame_sent_o   (frame_sent_o),
      .track_sent_o   (track_sent_o)
  );

  fsy_out_fifo_order #(
      .FRAMES(FRAMES)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .enable_i       (check_order_i),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .m_axis_tvalid_i(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_i (m_axis_tdata_o),
      .m_axis_tuser_i (m_axis_tuser_o),
      .m_axis_tlast_i (m_axis_tlast_o),
      .frames_i       (frames_o)
  );

endmodule
