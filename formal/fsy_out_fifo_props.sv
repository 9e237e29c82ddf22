// Output FIFO proof wrapper

`include "fsy_assert.svh"

module fsy_out_fifo_props
  import fsy_pkg::*;
#(
    parameter  int unsigned FRAMES   = 2,
    localparam int unsigned BEATS    = FRAMES * FIFO_BEATS_PER_SLOT,
    localparam int unsigned FRAMES_W = $clog2(FRAMES + 1),
    localparam int unsigned ADDR_W   = $clog2(BEATS),
    localparam int unsigned SPAN_W   = 2,
    localparam int unsigned NUMBER_W = 8
) (
    input logic  clk_i,
    input logic  rst_ni,
    input logic  beat_valid_i,
    input beat_t beat_i,
    input logic  m_axis_tready_i
);

  localparam int unsigned PACKET_W = $clog2(MAX_PACKET_BEATS + 1);

  logic m_axis_tvalid;
  logic [BEAT_BITS-1:0] m_axis_tdata;
  tuser_t m_axis_tuser;
  logic m_axis_tlast;
  logic [FRAMES_W-1:0] frames;
  logic dropped;
  logic merge;
  logic sec;
  logic ded;
  logic [ADDR_W-1:0] ded_addr;
  logic frame_sent;
  logic track_sent;

  fsy_out_fifo #(
      .FRAMES(FRAMES)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tuser_o (m_axis_tuser),
      .m_axis_tlast_o (m_axis_tlast),
      .frames_o       (frames),
      .dropped_o      (dropped),
      .merge_o        (merge),
      .sec_o          (sec),
      .ded_o          (ded),
      .ded_addr_o     (ded_addr),
      .frame_sent_o   (frame_sent),
      .track_sent_o   (track_sent)
  );

  fsy_out_fifo_order #(
      .FRAMES(FRAMES)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (1'b1),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .m_axis_tvalid_i(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_i (m_axis_tdata),
      .m_axis_tuser_i (m_axis_tuser),
      .m_axis_tlast_i (m_axis_tlast),
      .frames_i       (frames)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Packets as the formatter sends them (two status beats, the tracks and the trailer), with frame
  // numbers that run on
  logic in_packet_q;
  logic [PACKET_W-1:0] index_q;
  logic known_q;
  logic [FRAME_W-1:0] next_q;
  logic first;
  gap_record_t record;

  assign first  = beat_valid_i && !in_packet_q;
  assign record = beat_i.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      index_q <= '0;
      known_q <= 1'b0;
    end else if (beat_valid_i) begin
      in_packet_q <= !beat_i.last;
      index_q <= beat_i.last ? '0 : index_q + 1'b1;
      if (first) begin
        known_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (first) begin
      next_q <= beat_i.user.kind == REC_GAP_INPUT ? record.last + 1'b1 : record.first + 1'b1;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (rst_ni && beat_valid_i) begin
      assume (!beat_i.user.merged && !beat_i.user.ecc_error);
      if (first) begin
        assume (record.first < (FRAME_W)'(2 ** NUMBER_W));
        assume (beat_i.user.kind == REC_GAP_INPUT || record.last == '0);
        assume (beat_i.user.kind inside {REC_STATUS, REC_GAP_INPUT});
        assume (beat_i.last == (beat_i.user.kind == REC_GAP_INPUT));
        assume (!known_q || record.first == next_q);
        if (beat_i.user.kind == REC_GAP_INPUT) begin
          assume (record.last - record.first < (FRAME_W)'(2 ** SPAN_W));
        end
      end else if (index_q == PACKET_W'(1)) begin
        assume (beat_i.user.kind == REC_STATUS);
        assume (!beat_i.last);
        assume (beat_i.data == '0);
      end else begin
        assume (beat_i.user.kind == (beat_i.last ? REC_STATUS : REC_TRACK));
        assume (beat_i.data == '0);
        assume (index_q < PACKET_W'(MAX_PACKET_BEATS - 1) || beat_i.last);
      end
    end
  end

endmodule
