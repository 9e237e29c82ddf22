// Cluster receiver proof harness

module fsy_calo_rx_props
  import fsy_pkg::*;
#(
    parameter int unsigned NUMBER_W = 3,
    parameter int unsigned GAP = RELEASE_FLOOR
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        arrive_i,
    input logic          [FRAME_W-1:0] arrive_frame_i,
    input cluster_list_t               arrive_clusters_i,
    input logic                        bad_i,
    input logic                        release_i,
    input frame_ctl_t                  release_ctl_i,
    input calo_cfg_t                   release_calo_i,
    input logic                        deadline_i,
    input frame_ctl_t                  deadline_ctl_i,
    input logic          [FRAME_W-1:0] deadline_frame_i
);

  // The receiver's judged frame is a cut point: the proof script connects arrive_i,
  // arrive_frame_i, arrive_clusters_i and bad_i in place of the receiver's arrive_q,
  // arrive_frame_q, staging_q and bad_q, so good arrivals and bad decisions may come in any cycle,
  // together or alone, with any clusters. The lane itself is idle and drops out of the proof.
  //
  // The buffers compare frame numbers for equality only, and at most eight numbers are in play at
  // once (four buffers, two past deadlines, an arrival and a deadline), so numbers below 2^3 reach
  // every case, restarts and repeats included.

  localparam int unsigned SINCE_W = $clog2(GAP + 1);
  localparam logic [SINCE_W-1:0] SINCE_FLOOR = SINCE_W'(GAP);

  logic                      started_q = 1'b0;
  logic        [SINCE_W-1:0] since_q;
  logic                      clusters_valid;
  frame_ctl_t                clusters_ctl;
  calo_frame_t               clusters;
  logic                      locked;
  logic                      crc;
  logic                      timeout;
  logic                      seq;
  logic                      cadence;
  logic                      absent;
  logic                      late;
  logic                      replaced;

  // Start in reset and stay out of it, with the cut receiver quiet in reset
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (!arrive_i && !bad_i);
    end else begin
      assume (rst_ni);
    end
  end

  // Keep frame numbers small
  always_comb begin
    assume (arrive_frame_i[FRAME_W-1:NUMBER_W] == '0);
    assume (deadline_frame_i[FRAME_W-1:NUMBER_W] == '0);
  end

  // Space the deadlines by at least GAP cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= SINCE_FLOOR;
    end else if (deadline_i) begin
      since_q <= SINCE_W'(1);
    end else if (since_q != SINCE_FLOOR) begin
      since_q <= since_q + 1'b1;
    end
  end

  always_comb begin
    if (deadline_i) begin
      assume (since_q == SINCE_FLOOR);
    end
  end

  fsy_calo_rx u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (1'b0),
      .data_i          ('0),
      .now_i           ('0),
      .timeout_i       (6'(TIMEOUT_MAX)),
      .release_i       (release_i),
      .release_ctl_i   (release_ctl_i),
      .release_calo_i  (release_calo_i),
      .deadline_i      (deadline_i),
      .deadline_ctl_i  (deadline_ctl_i),
      .deadline_frame_i(deadline_frame_i),
      .clusters_valid_o(clusters_valid),
      .clusters_ctl_o  (clusters_ctl),
      .clusters_o      (clusters),
      .locked_o        (locked),
      .crc_o           (crc),
      .timeout_o       (timeout),
      .seq_o           (seq),
      .cadence_o       (cadence),
      .absent_o        (absent),
      .late_o          (late),
      .replaced_o      (replaced)
  );

  // Show that the environment reaches every outcome
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (clusters_valid && clusters.present);
      cover (clusters_valid && clusters.cause == CALO_BAD);
      cover (clusters_valid && clusters.cause == CALO_MISSING);
      cover (late);
      cover (replaced);
    end
  end

endmodule
