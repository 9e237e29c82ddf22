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
  localparam int unsigned QUEUE_PUSHES = 3;
  localparam int unsigned PACKET_W = $clog2(MAX_PACKET_BEATS + 1);

  // Held packets
  logic [FRAMES_W-1:0] frames_q;
  logic [GAPS_W-1:0] gaps_q;
  logic [GAPS_W-1:0] gaps_arrive;
  logic gaps_full;
  logic depart_frame;
  logic depart_gap;
  logic track_sent;

  // Drop run
  logic run_open_q;
  logic [FRAME_W-1:0] run_first_q;
  logic [FRAME_W-1:0] run_last_q;
  logic [FRAME_W-1:0] run_next_q;
  logic run_open_arrive;
  logic [FRAME_W-1:0] run_first_arrive;
  logic [FRAME_W-1:0] run_last_arrive;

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
  logic drop;
  logic keep_beat;

  // Gap records
  logic queue_empty;
  logic queue_empty_arrive;
  logic close_arrive;
  logic place_close;
  logic queue_close;
  logic place_input;
  logic queue_input;
  logic close_depart;
  logic place_depart;
  logic queue_depart;
  logic drain;
  gap_record_t arrive_record;
  gap_record_t input_record;
  gap_record_t depart_record;
  beat_t queue_head;
  beat_t close_beat;
  beat_t input_beat;
  beat_t depart_beat;
  logic [QUEUE_PUSHES-1:0] queue_push;
  rec_type_e [QUEUE_PUSHES-1:0] queue_kind;
  gap_record_t [QUEUE_PUSHES-1:0] queue_record;
  logic merge;

  // Store
  logic [STORE_PUSHES-1:0] store_push;
  beat_t [STORE_PUSHES-1:0] store_beat;

  // Each cycle takes the arriving beat first, on the state at the start of the cycle, and then the
  // beat that leaves. A packet that leaves in the cycle another arrives still holds its place.

  // Classify the arriving beat
  assign first = beat_valid_i && !in_packet_q;
  assign gap_in = first && beat_i.user.kind == REC_GAP_INPUT;
  assign frame_in = first && !gap_in;
  assign number = beat_i.data[FRAME_W-1:0];
  assign continues = run_open_q && number == run_next_q;
  assign gaps_full = gaps_q == GAPS_W'(GAPS);

  // Accept a frame packet with a free frame place, nothing waiting, and a place for the run it closes
  assign accept = frame_in && frames_q < FRAMES_W'(FRAMES) && queue_empty &&
      !(run_open_q && gaps_full);
  assign drop = frame_in && !accept;

  // Close the run at an input-loss gap, an accepted frame or a number that does not continue it.
  // The input-loss record precedes its frame, so closing at the record keeps the numbers in order.
  assign close_arrive = run_open_q && (gap_in || (frame_in && (accept || !continues)));

  // Place the new records in the store, or queue them behind the waiting ones
  assign place_close = close_arrive && queue_empty && !gaps_full;
  assign queue_close = close_arrive && !place_close;
  assign place_input = gap_in && !queue_close && queue_empty &&
      gaps_q + GAPS_W'(place_close) < GAPS_W'(GAPS);
  assign queue_input = gap_in && !place_input;

  // State after the arrival
  assign gaps_arrive = gaps_q + GAPS_W'(place_close) + GAPS_W'(place_input);
  assign queue_empty_arrive = queue_empty && !queue_close && !queue_input;
  assign run_open_arrive = (run_open_q && !close_arrive) || drop;
  assign run_first_arrive = drop && !continues ? number : run_first_q;
  assign run_last_arrive = drop ? number : run_last_q;

  // Close the run when a frame packet leaves, and fill a freed gap place from the queue
  assign close_depart = depart_frame && run_open_arrive;
  assign place_depart = close_depart && queue_empty_arrive && gaps_arrive < GAPS_W'(GAPS);
  assign queue_depart = close_depart && !place_depart;
  assign drain = depart_gap && !queue_empty_arrive;

  // Records
  assign arrive_record = '{first: run_first_q, last: run_last_q};
  assign input_record = beat_i.data;
  assign depart_record = '{first: run_first_arrive, last: run_last_arrive};
  assign close_beat = '{
          last: 1'b1,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_GAP_FIFO},
          data: arrive_record
      };
  assign input_beat = '{
          last: 1'b1,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_GAP_INPUT},
          data: input_record
      };
  assign depart_beat = '{
          last: 1'b1,
          user: '{ecc_error: 1'b0, merged: 1'b0, kind: REC_GAP_FIFO},
          data: depart_record
      };

  // Queue the records in order
  assign queue_push = {queue_depart, queue_close && queue_input, queue_close || queue_input};
  assign queue_kind = {REC_GAP_FIFO, REC_GAP_INPUT, queue_close ? REC_GAP_FIFO : REC_GAP_INPUT};
  assign queue_record = {depart_record, input_record, queue_close ? arrive_record : input_record};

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
      .head_o       (queue_head),
      .merge_o      (merge)
  );

  // Append the placed records and the kept beats in order
  assign keep_beat = accept || (beat_valid_i && in_packet_q && keep_q);

  always_comb begin
    logic [1:0] slot;
    store_push = '0;
    store_beat = {STORE_PUSHES{beat_i}};
    slot = '0;
    if (place_close) begin
      store_push[slot] = 1'b1;
      store_beat[slot] = close_beat;
      slot = slot + 2'd1;
    end
    if (place_input) begin
      store_push[slot] = 1'b1;
      store_beat[slot] = input_beat;
      slot = slot + 2'd1;
    end else if (keep_beat) begin
      store_push[slot] = 1'b1;
      slot = slot + 2'd1;
    end
    if (place_depart) begin
      store_push[slot] = 1'b1;
      store_beat[slot] = depart_beat;
    end else if (drain) begin
      store_push[slot] = 1'b1;
      store_beat[slot] = queue_head;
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
      frames_q <= frames_q + FRAMES_W'(accept) - FRAMES_W'(depart_frame);
      gaps_q   <= gaps_arrive - GAPS_W'(depart_gap) + GAPS_W'(drain) + GAPS_W'(place_depart);
    end
  end

  // Drop run
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_open_q <= 1'b0;
    end else begin
      run_open_q <= run_open_arrive && !close_depart;
    end
  end

  always_ff @(posedge clk_i) begin
    run_first_q <= run_first_arrive;
    run_last_q  <= run_last_arrive;
    if (drop) begin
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
      dropped_o <= drop;
      merge_o <= merge;
      frame_sent_o <= depart_frame;
      track_sent_o <= track_sent;
    end
  end

  assign frames_o = frames_q;

  // Places
  `FSY_ASSERT(FramesBound, frames_q <= FRAMES_W'(FRAMES), clk_i, rst_ni)
  `FSY_ASSERT(GapsBound, gaps_q <= GAPS_W'(GAPS), clk_i, rst_ni)
  `FSY_ASSERT(QueueOnFull, queue_empty || gaps_full, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(FrameDepartEmpty, depart_frame && frames_q == '0, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(GapDepartEmpty, depart_gap && gaps_q == '0, clk_i, rst_ni)

  // Packet shape
  `FSY_ASSERT(GapSingle, !gap_in || beat_i.last, clk_i, rst_ni)
  `FSY_ASSERT(FrameLength, packet_beats_q < PACKET_W'(MAX_PACKET_BEATS), clk_i, rst_ni)
  `FSY_ASSERT(FrameStart, !frame_in || beat_i.user.kind == REC_STATUS, clk_i, rst_ni)

  // Order
  `FSY_ASSERT_NEVER(Overtake, accept && (queue_close || queue_input), clk_i, rst_ni)
  `FSY_ASSERT_NEVER(InputInPacket, place_input && keep_beat, clk_i, rst_ni)
  `FSY_ASSERT_NEVER(LeaveInPacket, (place_depart || drain) && keep_beat, clk_i, rst_ni)
  `FSY_COVER(MergeSeen, merge, clk_i, rst_ni)
  `FSY_COVER(FullDrop, frame_in && frames_q == FRAMES_W'(FRAMES), clk_i, rst_ni)

endmodule
