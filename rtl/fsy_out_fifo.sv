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

  localparam int unsigned GAPS = 2 * FRAMES;
  localparam int unsigned GAPS_W = $clog2(GAPS + 1);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned STORE_PUSHES = 3;
  localparam int unsigned PACKET_W = $clog2(MAX_PACKET_BEATS + 1);

  // Held packets
  logic [FRAMES_W-1:0] frames_q;
  logic [FRAMES_W-1:0] frames_left;
  logic [GAPS_W-1:0] gaps_q;
  logic [GAPS_W-1:0] gaps_left;
  logic depart_frame;
  logic depart_gap;
  logic track_sent;

  // Drop run
  logic run_open_q;
  logic [FRAME_W-1:0] run_first_q;
  logic [FRAME_W-1:0] run_last_q;
  logic [FRAME_W-1:0] run_next_q;
  logic run_open_now;

  // Incoming packet
  logic in_packet_q;
  logic keep_q;
  logic [PACKET_W-1:0] packet_beats_q;
  logic first;
  logic gap_in;
  logic frame_in;
  logic [FRAME_W-1:0] number;
  logic continues;
  logic accept;
  logic keep_beat;

  // Gap records
  logic queue_empty;
  logic queue_single;
  logic queue_clear;
  logic [GAPS_W-1:0] gaps_drained;
  logic gaps_full;
  logic waiting;
  logic drain;
  logic close_depart;
  logic close_arrive;
  logic close;
  logic place_close;
  logic queue_close;
  logic place_input;
  logic queue_input;
  gap_record_t run_record;
  gap_record_t input_record;
  beat_t queue_head;
  beat_t close_beat;
  beat_t input_beat;
  logic [1:0] queue_push;
  rec_type_e [1:0] queue_kind;
  gap_record_t [1:0] queue_record;
  logic merge;

  // Store
  logic [STORE_PUSHES-1:0] store_push;
  beat_t [STORE_PUSHES-1:0] store_beat;

  // Free the places of departed packets
  assign frames_left = frames_q - FRAMES_W'(depart_frame);
  assign gaps_left = gaps_q - GAPS_W'(depart_gap);

  // Move the oldest waiting record into the store
  assign drain = !queue_empty && gaps_left < GAPS_W'(GAPS);
  assign gaps_drained = gaps_left + GAPS_W'(drain);
  assign queue_clear = queue_empty || (queue_single && drain);

  // Close the run when a frame packet leaves
  assign close_depart = depart_frame && run_open_q;
  assign run_open_now = run_open_q && !close_depart;

  // Classify the arriving beat
  assign first = beat_valid_i && !in_packet_q;
  assign gap_in = first && beat_i.user.kind == REC_GAP_INPUT;
  assign frame_in = first && !gap_in;
  assign number = beat_i.data[FRAME_W-1:0];
  assign continues = run_open_now && number == run_next_q;

  // Accept a frame packet only with a free frame place and nothing waiting ahead of it
  assign gaps_full = gaps_drained == GAPS_W'(GAPS);
  assign waiting = !queue_clear || (close_depart && gaps_full);
  assign accept = frame_in && frames_left < FRAMES_W'(FRAMES) && !waiting &&
      !(run_open_now && gaps_full);

  // Close the run at an input-loss gap, an accepted frame or a number that does not continue it.
  // The input-loss record precedes its frame, so closing at the record keeps the numbers in order.
  assign close_arrive = run_open_now && (gap_in || (frame_in && (accept || !continues)));
  assign close = close_depart || close_arrive;

  // Place the new records in the store, or queue them behind the waiting ones
  assign place_close = close && queue_clear && !gaps_full;
  assign queue_close = close && !place_close;
  assign place_input = gap_in && !queue_close && queue_clear &&
      gaps_drained + GAPS_W'(place_close) < GAPS_W'(GAPS);
  assign queue_input = gap_in && !place_input;

  assign run_record = '{first: run_first_q, last: run_last_q};
  assign input_record = beat_i.data;
  assign close_beat = '{
          last: 1'b1,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_GAP_FIFO},
          data: run_record
      };
  assign input_beat = '{
          last: 1'b1,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_GAP_INPUT},
          data: input_record
      };

  // Queue the records in order
  assign queue_push = {queue_close && queue_input, queue_close || queue_input};
  assign queue_kind = {REC_GAP_INPUT, queue_close ? REC_GAP_FIFO : REC_GAP_INPUT};
  assign queue_record = {input_record, queue_close ? run_record : input_record};

  fsy_gap_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_gap_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (queue_push),
      .push_kind_i  (queue_kind),
      .push_record_i(queue_record),
      .pop_i        (drain),
      .empty_o      (queue_empty),
      .single_o     (queue_single),
      .head_o       (queue_head),
      .merge_o      (merge)
  );

  // Append the placed records and the kept beats in order
  assign keep_beat = accept || (beat_valid_i && in_packet_q && keep_q);

  always_comb begin
    logic [1:0] slot;
    store_push = '0;
    store_beat = {beat_i, beat_i, beat_i};
    slot = '0;
    if (drain) begin
      store_push[slot] = 1'b1;
      store_beat[slot] = queue_head;
      slot = slot + 2'd1;
    end
    if (place_close) begin
      store_push[slot] = 1'b1;
      store_beat[slot] = close_beat;
      slot = slot + 2'd1;
    end
    if (place_input) begin
      store_push[slot] = 1'b1;
      store_beat[slot] = input_beat;
    end else if (keep_beat) begin
      store_push[slot] = 1'b1;
    end
  end

  fsy_fifo_store #(
      .BEATS (BEATS),
      .PUSHES(STORE_PUSHES)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (store_push),
      .push_beat_i    (store_beat),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .depart_frame_o (depart_frame),
      .depart_gap_o   (depart_gap),
      .track_sent_o   (track_sent),
      .sec_o          (sec_o),
      .ded_o          (ded_o),
      .ded_addr_o     (ded_addr_o)
  );

  // Held packets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q <= '0;
      gaps_q   <= '0;
    end else begin
      frames_q <= frames_left + FRAMES_W'(accept);
      gaps_q   <= gaps_left + GAPS_W'(drain) + GAPS_W'(place_close) + GAPS_W'(place_input);
    end
  end

  // Drop run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_open_q <= 1'b0;
    end else if (frame_in && !accept) begin
      run_open_q <= 1'b1;
    end else if (close) begin
      run_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_in && !accept) begin
      if (!continues) begin
        run_first_q <= number;
      end
      run_last_q <= number;
      run_next_q <= number + 1'b1;
    end
  end

  // Incoming packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      keep_q <= 1'b0;
      packet_beats_q <= '0;
    end else if (beat_valid_i) begin
      in_packet_q <= !beat_i.last;
      if (first) begin
        keep_q <= accept;
      end
      packet_beats_q <= beat_i.last ? '0 : packet_beats_q + PACKET_W'(1);
    end
  end

  // Counter pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_o <= 1'b0;
      merge_o <= 1'b0;
      frame_sent_o <= 1'b0;
      track_sent_o <= 1'b0;
    end else begin
      dropped_o <= frame_in && !accept;
      merge_o <= merge;
      frame_sent_o <= depart_frame;
      track_sent_o <= track_sent;
    end
  end

  assign frames_o = frames_q;

  // Places
  `FSY_ASSERT(FramesBound, frames_q <= FRAMES_W'(FRAMES), clk_i, rst_ni)
  `FSY_ASSERT(GapsBound, gaps_q <= GAPS_W'(GAPS), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(FrameDepartEmpty, depart_frame && frames_q == '0, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(GapDepartEmpty, depart_gap && gaps_q == '0, clk_i, rst_ni)

  // Packet shape
  `FSY_ASSERT(GapSingle, !gap_in || beat_i.last, clk_i, rst_ni)
  `FSY_ASSERT(FrameLength, packet_beats_q < PACKET_W'(MAX_PACKET_BEATS), clk_i, rst_ni)
  `FSY_ASSERT(FrameStart, !frame_in || beat_i.user.kind == REC_STATUS, clk_i, rst_ni)

  // Order
  `FSY_ASSERT_NEVER(Overtake, accept && (queue_close || queue_input), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(InputInPacket, place_input && keep_beat, clk_i, rst_ni)
  `FSY_COVER(MergeSeen, merge, clk_i, rst_ni)
  `FSY_COVER(FullDrop, frame_in && frames_left == FRAMES_W'(FRAMES), clk_i, rst_ni)

endmodule
