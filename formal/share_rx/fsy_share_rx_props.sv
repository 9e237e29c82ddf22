// Share receive port proof harness

module fsy_share_rx_props
  import fsy_pkg::*;
#(
    parameter int unsigned NUMBER_W = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       valid_i,
    input logic       [BEAT_BITS-1:0] data_i,
    input logic                       crc_right_i,
    input logic                       deadline_i,
    input frame_ctl_t                 deadline_ctl_i,
    input logic       [  FRAME_W-1:0] deadline_frame_i
);

  // Beats are free. A beat that follows two beats may instead carry the right CRC of those two and
  // its own low half, so good packets come as easily as bad ones. Frame numbers are kept below
  // 2^NUMBER_W so that they repeat, and deadlines may come in any cycle.

  localparam int unsigned CRC_W = 32;
  localparam int unsigned MESSAGE_W = 2 * BEAT_BITS + CRC_W;

  logic                          started_q = 1'b0;
  logic          [          1:0] beat_valid_q;
  logic          [BEAT_BITS-1:0] previous_q;
  logic          [BEAT_BITS-1:0] before_q;
  logic          [    CRC_W-1:0] crc;
  logic          [BEAT_BITS-1:0] data;
  logic                          halo_valid;
  frame_ctl_t                    halo_ctl;
  halo_t                         halo;
  share_events_t                 events;

  // Start in reset and stay out of it
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Keep frame numbers small
  always_comb begin
    assume (deadline_frame_i[FRAME_W-1:NUMBER_W] == '0);
    if (data_i[BEAT_BITS-1-:16] == SHARE_MARKER) begin
      assume (data_i[FRAME_W-1:NUMBER_W] == '0);
    end
  end

  // Offer the right CRC after two beats
  function automatic logic [CRC_W-1:0] zlib_crc(input logic [MESSAGE_W-1:0] message);
    logic [CRC_W-1:0] state;
    state = '1;
    for (int i = 0; i < MESSAGE_W; i++) begin
      if (state[0] ^ message[i]) begin
        state = (state >> 1) ^ 32'hEDB8_8320;
      end else begin
        state = state >> 1;
      end
    end
    return ~state;
  endfunction

  assign crc  = zlib_crc({data_i[CRC_W-1:0], previous_q, before_q});
  assign data = crc_right_i && beat_valid_q == 2'b11 ? {crc, data_i[CRC_W-1:0]} : data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
      previous_q   <= '0;
      before_q     <= '0;
    end else begin
      beat_valid_q <= {beat_valid_q[0], valid_i};
      previous_q   <= data;
      before_q     <= previous_q;
    end
  end

  fsy_share_rx #(
      .EDGE(EDGE_LOWER)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (valid_i),
      .data_i          (data),
      .deadline_i      (deadline_i),
      .deadline_ctl_i  (deadline_ctl_i),
      .deadline_frame_i(deadline_frame_i),
      .halo_valid_o    (halo_valid),
      .halo_ctl_o      (halo_ctl),
      .halo_o          (halo),
      .events_o        (events)
  );

  // Show that the environment reaches every outcome
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (halo_valid && halo.present && halo.complete);
      cover (halo_valid && halo.cause == HALO_DEGRADED);
      cover (halo_valid && halo.cause == HALO_BAD);
      cover (halo_valid && halo.cause == HALO_MISSING);
      cover (events.late);
      cover (events.replaced);
    end
  end

endmodule
