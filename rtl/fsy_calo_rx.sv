// Cluster lane receiver and buffers

`include "fsy_assert.svh"

module fsy_calo_rx
  import fsy_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  logic        [BEAT_BITS-1:0] data_i,
    input  logic        [   TIME_W-1:0] now_i,
    input  logic        [          5:0] timeout_i,
    input  logic                        release_i,
    input  frame_ctl_t                  release_ctl_i,
    input  calo_cfg_t                   release_calo_i,
    input  logic                        deadline_i,
    input  frame_ctl_t                  deadline_ctl_i,
    input  logic        [  FRAME_W-1:0] deadline_frame_i,
    output logic                        clusters_valid_o,
    output frame_ctl_t                  clusters_ctl_o,
    output calo_frame_t                 clusters_o,
    output logic                        locked_o,
    output logic                        crc_o,
    output logic                        timeout_o,
    output logic                        seq_o,
    output logic                        cadence_o,
    output logic                        absent_o,
    output logic                        late_o,
    output logic                        replaced_o
);

  // A good frame arrives, and a bad one is decided, in the cycle its beat is at the port. The
  // input register and the judging register show both two cycles later. The send unit strobes the
  // deadline one cycle after the deadline and the strobe is registered here, so an arrival and a
  // deadline of one cycle meet here in one cycle. The copy leaves two cycles after the registered
  // deadline.
  //
  // Four buffers keep a frame that completes 32 cycles before its anchor until a deadline after a
  // release 40 cycles late (t_anchor + 93, or + 85 in the small build) only while the anchors four
  // frames away lie more than 125 cycles off (117 small), so that at most three other deadlines
  // and three other arrivals fall in between. The nominal period of 32 cycles leaves 3 cycles (11
  // small). Within the input contract the release floor and the trailer spacing cover the span
  // alone.

  localparam int unsigned BUFFERS = CALO_BUFFERS;
  localparam int unsigned PAST = 2;
  localparam int unsigned AGE_W = 2;
  localparam int unsigned IDLE_W = 6;
  localparam int unsigned GAP_W = 5;
  localparam int unsigned ID_W = 8;
  localparam int unsigned MARKER_W = 16;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned MARKER_LOW = 48;
  localparam int unsigned ID_LOW = 40;
  localparam int unsigned VALID_BIT = 63;
  localparam int unsigned FIELDS_W = ENERGY_W + 2 * CODE_W;
  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(BUFFERS - 1);
  localparam logic [BEAT_IDX_W-1:0] TRAILER_BEAT = BEAT_IDX_W'(CLUSTERS);
  localparam logic [GAP_W-1:0] GAP_MAX = '1;

  // The aligner's release strobe follows the spec's release cycle by 8 cycles and a bad decision
  // shows on bad_q 2 cycles after its cycle, so the decision is delayed by the difference before it
  // meets the release.
  localparam int unsigned RELEASE_OFFSET = 8;
  localparam int unsigned BAD_OFFSET = 2;
  localparam int unsigned BAD_DELAY = RELEASE_OFFSET - BAD_OFFSET;

  typedef enum logic [1:0] {
    RX_HUNT,
    RX_RECEIVE,
    RX_IDLE
  } rx_state_e;

  typedef logic [BUFFERS-1:0][BUFFERS-1:0] order_t;

  // Mark buffer i as written before buffer j, for every i below j
  function automatic order_t first_order();
    order_t order;
    for (int i = 0; i < BUFFERS; i++) begin
      for (int j = 0; j < BUFFERS; j++) begin
        order[i][j] = i < j;
      end
    end
    return order;
  endfunction

  // Input register
  logic                                             valid_q;
  logic          [      BEAT_BITS-1:0]              data_q;

  // Receiver state
  rx_state_e                                        state_d;
  rx_state_e                                        state_q;
  logic          [     BEAT_IDX_W-1:0]              beat_d;
  logic          [     BEAT_IDX_W-1:0]              beat_q;
  logic          [        FRAME_W-1:0]              frame_q;
  logic          [         IDLE_W-1:0]              idle_d;
  logic          [         IDLE_W-1:0]              idle_q;
  logic          [          GAP_W-1:0]              gap_d;
  logic          [          GAP_W-1:0]              gap_q;
  logic                                             trailer_seen_q;
  logic                                             previous_valid_q;
  logic          [        FRAME_W-1:0]              previous_q;
  cluster_list_t                                    staging_q;

  // Beat decode
  logic          [       MARKER_W-1:0]              marker;
  logic          [           ID_W-1:0]              lane_id;
  logic          [          CRC_W-1:0]              crc;
  cluster_t                                         beat_cluster;
  logic                                             good_header;
  logic                                             good_trailer;
  logic                                             locked;
  logic                                             header_seen;
  logic                                             cluster_beat;
  logic                                             trailer_beat;
  logic                                             framing_error;
  logic                                             timeout;
  logic                                             timeout_receive;
  logic                                             seq_error;
  logic                                             cadence_error;

  // Judged frame and receiver events
  logic                                             arrive_q;
  logic          [        FRAME_W-1:0]              arrive_frame_q;
  logic                                             bad_q;
  logic                                             crc_event_q;
  logic                                             timeout_event_q;
  logic                                             seq_event_q;
  logic                                             cadence_event_q;

  // Deadline and frame snapshots
  logic                                             deadline_q;
  frame_ctl_t                                       deadline_ctl_q;
  logic          [        FRAME_W-1:0]              deadline_frame_q;
  calo_cfg_t     [          SLOTS-1:0]              slot_cfg_q;
  calo_cfg_t                                        deadline_cfg;

  // Buffers and past deadlines
  logic          [        BUFFERS-1:0]              buffer_valid_d;
  logic          [        BUFFERS-1:0]              buffer_valid_q;
  logic          [        BUFFERS-1:0][  AGE_W-1:0] age_d;
  logic          [        BUFFERS-1:0][  AGE_W-1:0] age_q;
  logic          [        BUFFERS-1:0][FRAME_W-1:0] buffer_frame_q;
  cluster_list_t [        BUFFERS-1:0]              buffer_clusters_q;
  order_t                                           older_d;
  order_t                                           older_q;
  logic          [           PAST-1:0]              past_valid_q;
  logic          [        FRAME_W-1:0]              past_frame_q      [PAST];
  logic          [      BAD_DELAY-1:0]              bad_pipe_q;
  logic                                             bad_since_q;
  logic          [          SLOTS-1:0]              slot_bad_q;

  // Arrival rules
  logic                                             late;
  logic                                             accept;
  logic                                             hit_new;
  logic                                             store;
  logic          [        BUFFERS-1:0]              same;
  logic          [        BUFFERS-1:0]              match;
  logic          [        BUFFERS-1:0]              earliest;
  logic          [        BUFFERS-1:0]              free_first;
  logic          [        BUFFERS-1:0]              target;
  logic                                             replace;
  logic          [        BUFFERS-1:0]              write;

  // Deadline copy
  logic                                             used;
  cluster_list_t                                    chosen;
  calo_cause_e                                      cause;
  logic                                             copy_valid_q;
  frame_ctl_t                                       copy_ctl_q;
  calo_cfg_t                                        copy_cfg_q;
  logic                                             copy_present_q;
  calo_cause_e                                      copy_cause_q;
  cluster_list_t                                    copy_clusters_q;
  logic          [       CLUSTERS-1:0]              qualify;
  logic          [       CLUSTERS-1:0]              qualify_q;
  logic          [CLUSTER_COUNT_W-1:0]              count;
  logic          [CLUSTER_COUNT_W-1:0]              count_q;
  logic                                             out_valid_q;
  logic                                             absent_q;
  logic                                             late_q;
  logic                                             replaced_q;

  // Register the lane input
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      data_q  <= '0;
    end else begin
      valid_q <= valid_i;
      data_q  <= data_i;
    end
  end

  // Decode the beat
  assign marker = data_q[MARKER_LOW+:MARKER_W];
  assign lane_id = data_q[ID_LOW+:ID_W];
  assign good_header = valid_q && marker == HEADER_MARKER && lane_id == CALO_LANE_ID;
  assign good_trailer = marker == TRAILER_MARKER && lane_id == CALO_LANE_ID &&
      data_q[CRC_W-1:0] == crc;
  assign locked = state_q != RX_HUNT;
  assign header_seen = good_header && state_q != RX_RECEIVE;
  assign cluster_beat = valid_q && state_q == RX_RECEIVE && beat_q != TRAILER_BEAT;
  assign trailer_beat = valid_q && state_q == RX_RECEIVE && beat_q == TRAILER_BEAT;
  assign beat_cluster = {data_q[VALID_BIT], data_q[FIELDS_W-1:0]};

  // Flag a beat other than a good header after a frame
  assign framing_error = valid_q && state_q == RX_IDLE && !good_header;

  // Count beatless cycles while locked
  assign timeout = locked && !valid_q && 7'(idle_q) + 7'd1 >= 7'(timeout_i);
  assign timeout_receive = timeout && state_q == RX_RECEIVE;
  assign idle_d = !locked || valid_q ? '0 : idle_q + IDLE_W'(idle_q != '1);

  // Check the frame number and the trailer spacing
  assign seq_error = previous_valid_q && frame_q != previous_q + 1'b1;
  assign cadence_error = trailer_seen_q && gap_q < GAP_W'(CADENCE_MIN);
  assign gap_d = trailer_beat ? GAP_W'(1) : gap_q + GAP_W'(gap_q != GAP_MAX);

  // Step the receiver
  always_comb begin
    state_d = state_q;
    case (state_q)
      RX_HUNT: begin
        if (header_seen) begin
          state_d = RX_RECEIVE;
        end
      end
      RX_RECEIVE: begin
        if (trailer_beat) begin
          state_d = good_trailer ? RX_IDLE : RX_HUNT;
        end else if (timeout) begin
          state_d = RX_HUNT;
        end
      end
      RX_IDLE: begin
        if (header_seen) begin
          state_d = RX_RECEIVE;
        end else if (valid_q || timeout) begin
          state_d = RX_HUNT;
        end
      end
      default: state_d = RX_HUNT;
    endcase
  end

  // Count cluster beats
  always_comb begin
    beat_d = beat_q;
    if (header_seen) begin
      beat_d = '0;
    end else if (cluster_beat) begin
      beat_d = beat_q + BEAT_IDX_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RX_HUNT;
      beat_q <= '0;
      frame_q <= '0;
      idle_q <= '0;
      gap_q <= GAP_MAX;
      trailer_seen_q <= 1'b0;
      previous_valid_q <= 1'b0;
      previous_q <= '0;
    end else begin
      state_q <= state_d;
      beat_q  <= beat_d;
      idle_q  <= idle_d;
      gap_q   <= gap_d;
      if (header_seen) begin
        frame_q <= data_q[FRAME_W-1:0];
      end
      if (trailer_beat) begin
        trailer_seen_q <= 1'b1;
      end
      if (trailer_beat && good_trailer) begin
        previous_valid_q <= 1'b1;
        previous_q <= frame_q;
      end
    end
  end

  // Stage each cluster at its place in the frame
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < CLUSTERS; i++) begin
      if (cluster_beat && beat_q == BEAT_IDX_W'(i)) begin
        staging_q[i] <= beat_cluster;
      end
    end
  end

  // Check the trailer against the CRC of the header and the cluster beats
  fsy_crc32_64 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(header_seen),
      .valid_i(header_seen || cluster_beat),
      .data_i (data_q),
      .crc_o  (crc)
  );

  // Judge the frame and register the lane events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q <= 1'b0;
      arrive_frame_q <= '0;
      bad_q <= 1'b0;
      crc_event_q <= 1'b0;
      timeout_event_q <= 1'b0;
      seq_event_q <= 1'b0;
      cadence_event_q <= 1'b0;
    end else begin
      arrive_q <= trailer_beat && good_trailer;
      if (trailer_beat) begin
        arrive_frame_q <= frame_q;
      end
      bad_q <= trailer_beat && !good_trailer || framing_error || timeout_receive;
      crc_event_q <= trailer_beat && !good_trailer || framing_error;
      timeout_event_q <= timeout_receive;
      seq_event_q <= trailer_beat && good_trailer && seq_error;
      cadence_event_q <= trailer_beat && cadence_error;
    end
  end

  // Register the deadline and keep each released frame's snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deadline_q <= 1'b0;
      deadline_ctl_q <= '0;
      deadline_frame_q <= '0;
      slot_cfg_q <= '0;
    end else begin
      deadline_q <= deadline_i;
      deadline_ctl_q <= deadline_ctl_i;
      deadline_frame_q <= deadline_frame_i;
      if (release_i) begin
        slot_cfg_q[release_ctl_i.slot] <= release_calo_i;
      end
    end
  end

  assign deadline_cfg = slot_cfg_q[deadline_ctl_q.slot];

  // Compare the arrival and the deadline with the buffers and the past deadlines
  always_comb begin
    late = 1'b0;
    for (int d = 0; d < PAST; d++) begin
      late |= arrive_q && past_valid_q[d] && arrive_frame_q == past_frame_q[d];
    end
    for (int b = 0; b < BUFFERS; b++) begin
      same[b]  = buffer_valid_q[b] && buffer_frame_q[b] == arrive_frame_q;
      match[b] = buffer_valid_q[b] && buffer_frame_q[b] == deadline_frame_q;
    end
    accept  = arrive_q && !late;
    hit_new = deadline_q && accept && arrive_frame_q == deadline_frame_q;
    store   = accept && !hit_new;
    used    = hit_new || match != '0;
  end

  // Find the first free buffer and the earliest arrival
  always_comb begin
    free_first = '0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (!buffer_valid_q[b]) begin
        free_first = BUFFERS'(1) << b;
      end
    end
    for (int b = 0; b < BUFFERS; b++) begin
      earliest[b] = (older_q[b] | BUFFERS'(1) << b) == '1;
    end
  end

  // Place an arrival that the deadline does not use at once. With all buffers full, an arrival in
  // a deadline cycle takes the buffer of the frame that the deadline uses, which is still read for
  // the copy in this cycle.
  always_comb begin
    replace = 1'b0;
    if (same != '0) begin
      target  = same;
      replace = 1'b1;
    end else if (buffer_valid_q != '1) begin
      target = free_first;
    end else if (deadline_q && match != '0) begin
      target = match;
    end else begin
      target  = earliest;
      replace = 1'b1;
    end
    write = store ? target : '0;
  end

  // Free the deadline's frame and every frame at its fourth deadline, counting a deadline of the
  // arrival cycle
  always_comb begin
    older_d = older_q;
    for (int b = 0; b < BUFFERS; b++) begin
      buffer_valid_d[b] = buffer_valid_q[b];
      age_d[b] = age_q[b];
      if (write[b]) begin
        buffer_valid_d[b] = 1'b1;
        age_d[b] = AGE_W'(deadline_q);
        for (int other = 0; other < BUFFERS; other++) begin
          if (other != b) begin
            older_d[b][other] = 1'b0;
            older_d[other][b] = 1'b1;
          end
        end
      end else if (deadline_q && buffer_valid_q[b]) begin
        buffer_valid_d[b] = !match[b] && age_q[b] != AGE_LAST;
        age_d[b] = age_q[b] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= '0;
      age_q <= '0;
      older_q <= first_order();
      past_valid_q <= '0;
    end else begin
      buffer_valid_q <= buffer_valid_d;
      age_q <= age_d;
      older_q <= older_d;
      if (deadline_q) begin
        past_valid_q <= {past_valid_q[0], 1'b1};
      end
    end
  end

  // Give each released frame the bad decisions since the previous release. A cluster frame of F
  // completes before F-1's deadline under the input contract, so the deadlines cannot bound it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_pipe_q  <= '0;
      bad_since_q <= 1'b0;
      slot_bad_q  <= '0;
    end else begin
      bad_pipe_q <= {bad_pipe_q[BAD_DELAY-2:0], bad_q};
      if (release_i) begin
        slot_bad_q[release_ctl_i.slot] <= bad_since_q || bad_pipe_q[BAD_DELAY-1];
        bad_since_q <= 1'b0;
      end else if (bad_pipe_q[BAD_DELAY-1]) begin
        bad_since_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (write[b]) begin
        buffer_frame_q[b] <= arrive_frame_q;
        buffer_clusters_q[b] <= staging_q;
      end
    end
    if (deadline_q) begin
      past_frame_q[1] <= past_frame_q[0];
      past_frame_q[0] <= deadline_frame_q;
    end
  end

  // Choose the deadline's frame, the arrival first, and judge the cause of absent clusters
  always_comb begin
    chosen = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      chosen |= buffer_clusters_q[b] & {$bits(cluster_list_t) {match[b]}};
    end
    if (hit_new) begin
      chosen = staging_q;
    end
    if (used) begin
      cause = CALO_NONE;
    end else if (slot_bad_q[deadline_ctl_q.slot]) begin
      cause = CALO_BAD;
    end else begin
      cause = CALO_MISSING;
    end
  end

  // Copy the frame's clusters at its deadline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= 1'b0;
      copy_ctl_q <= '0;
      copy_cfg_q <= '0;
      copy_present_q <= 1'b0;
      copy_cause_q <= CALO_NONE;
      copy_clusters_q <= '0;
    end else begin
      copy_valid_q <= deadline_q;
      if (deadline_q) begin
        copy_ctl_q <= deadline_ctl_q;
        copy_cfg_q <= deadline_cfg;
        copy_present_q <= used;
        copy_cause_q <= cause;
        copy_clusters_q <= chosen;
      end
    end
  end

  // Qualify the copied clusters under the frame's own energy minimum
  always_comb begin
    count = '0;
    for (int i = 0; i < CLUSTERS; i++) begin
      qualify[i] = copy_clusters_q[i].valid && copy_clusters_q[i].energy >= copy_cfg_q.e_min;
      count += CLUSTER_COUNT_W'(qualify[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      qualify_q <= '0;
      count_q <= '0;
      absent_q <= 1'b0;
      late_q <= 1'b0;
      replaced_q <= 1'b0;
    end else begin
      out_valid_q <= copy_valid_q;
      if (copy_valid_q) begin
        qualify_q <= qualify;
        count_q   <= count;
      end
      absent_q <= deadline_q && deadline_cfg.enable && !used;
      late_q <= late;
      replaced_q <= write != '0 && replace;
    end
  end

  assign clusters_valid_o = out_valid_q;
  assign clusters_ctl_o = copy_ctl_q;
  assign clusters_o.cfg = copy_cfg_q;
  assign clusters_o.present = copy_present_q;
  assign clusters_o.cause = copy_cause_q;
  assign clusters_o.count = count_q;
  assign clusters_o.qualify = qualify_q;
  assign clusters_o.clusters = copy_clusters_q;
  assign locked_o = locked;
  assign crc_o = crc_event_q;
  assign timeout_o = timeout_event_q;
  assign seq_o = seq_event_q;
  assign cadence_o = cadence_event_q;
  assign absent_o = absent_q;
  assign late_o = late_q;
  assign replaced_o = replaced_q;

  // Unused fields of the release and the time base
  logic unused_inputs;
  assign unused_inputs = ^{now_i, release_ctl_i};

  // Note the slots released and not yet past their deadline, for the checks
  logic [SLOTS-1:0] awaiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awaiting_q <= '0;
    end else begin
      if (deadline_q) begin
        awaiting_q[deadline_ctl_q.slot] <= 1'b0;
      end
      if (release_i) begin
        awaiting_q[release_ctl_i.slot] <= 1'b1;
      end
    end
  end

  // Check the buffers
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer_checks
    for (genvar other = b + 1; other < BUFFERS; other++) begin : g_pair
      `FSY_ASSERT_NEVER(
          OneBufferPerNumber,
          buffer_valid_q[b] && buffer_valid_q[other] && buffer_frame_q[b] == buffer_frame_q[other],
          clk_i, rst_ni)
    end
    `FSY_ASSERT(KeptWithoutDeadline,
                buffer_valid_q[b] && !deadline_q && !write[b] |=> buffer_valid_q[b] && $stable(
                    buffer_frame_q[b]
                ) && $stable(
                    buffer_clusters_q[b]
                ),
                clk_i, rst_ni)
    `FSY_ASSERT(FreedOnlyByRule,
                buffer_valid_q[b] && !buffer_valid_d[b] |->
                    deadline_q && (match[b] || age_q[b] == AGE_LAST),
                clk_i, rst_ni)
    `FSY_ASSERT(
        FreedAtFourthDeadline,
        deadline_q && buffer_valid_q[b] && !write[b] && age_q[b] == AGE_LAST |=> !buffer_valid_q[b],
        clk_i, rst_ni)
    `FSY_ASSERT(AgeCountsDeadlines,
                deadline_q && buffer_valid_q[b] && !write[b] && !match[b] && age_q[b] != AGE_LAST
                |=> buffer_valid_q[b] && age_q[b] == $past(
                    age_q[b]
                ) + 1'b1,
                clk_i, rst_ni)
    `FSY_ASSERT(OverwrittenByRule,
                write[b] && buffer_valid_q[b] |->
                    same[b] || buffer_valid_q == '1 &&
                    (deadline_q && match != '0 ? match[b] : earliest[b]),
                clk_i, rst_ni)
    `FSY_ASSERT(StoredFrameCopied,
                deadline_q && match[b] && !hit_new |=> copy_present_q && copy_clusters_q == $past(
                    buffer_clusters_q[b]
                ),
                clk_i, rst_ni)
  end
  `FSY_ASSERT(OneStoredPerDeadline, deadline_q |-> $onehot0(match), clk_i, rst_ni)
  `FSY_ASSERT(OneWritePerArrival, $onehot0(write), clk_i, rst_ni)
  `FSY_ASSERT(EarliestWhenFull, buffer_valid_q == '1 |-> $onehot(earliest), clk_i, rst_ni)
  `FSY_ASSERT(LateStoresNothing, late |-> write == '0 && !hit_new, clk_i, rst_ni)
  `FSY_ASSERT(UsedAtOnceStoresNothing, hit_new |-> write == '0, clk_i, rst_ni)
  `FSY_ASSERT(ArrivalCopied, hit_new |=> copy_present_q && copy_clusters_q == $past(staging_q),
              clk_i, rst_ni)
  `FSY_ASSERT(
      ReplacedCounted,
      (write != '0 && replace) == ((write & buffer_valid_q & ~(deadline_q ? match : '0)) != '0),
      clk_i, rst_ni)

  // Check the deadlines and the copy
  `FSY_ASSERT(DeadlineSpacing, deadline_i |=> !deadline_i [* RELEASE_FLOOR - 1], clk_i, rst_ni)
  `FSY_ASSERT(DeadlineAfterRelease, deadline_q |-> awaiting_q[deadline_ctl_q.slot], clk_i, rst_ni)
  `FSY_ASSERT(CopyPerDeadline, deadline_q |-> ##2 clusters_valid_o, clk_i, rst_ni)
  `FSY_ASSERT(CopyOnlyAtDeadline, clusters_valid_o |-> $past(deadline_q, 2), clk_i, rst_ni)
  `FSY_ASSERT(AbsentIsEmpty, copy_valid_q && !copy_present_q |-> copy_clusters_q == '0, clk_i,
              rst_ni)

  // Check the receiver
  `FSY_ASSERT(OneLaneEvent, $onehot0({trailer_beat, framing_error, timeout_receive}), clk_i, rst_ni)
  `FSY_ASSERT(BeatInRange, beat_q <= TRAILER_BEAT, clk_i, rst_ni)
  `FSY_ASSERT(TimeoutInRange, 32'(timeout_i) >= TIMEOUT_MIN && 32'(timeout_i) <= TIMEOUT_MAX,
              clk_i, rst_ni)
  `FSY_COVER(FrameReplaced, replaced_q, clk_i, rst_ni)
  `FSY_COVER(FrameLate, late_q, clk_i, rst_ni)
  `FSY_COVER(CopyFromArrival, hit_new, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(ControlKnown, {valid_i, release_i, deadline_i}, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {clusters_valid_o, clusters_ctl_o, clusters_o, locked_o, crc_o,
                                   timeout_o, seq_o, cadence_o, absent_o, late_o, replaced_o},
                    clk_i, rst_ni)

endmodule
