// Share receive port checks

`include "fsy_assert.svh"

module fsy_share_rx_checks
  import fsy_pkg::*;
#(
    localparam int unsigned BUFFERS = 2,
    localparam int unsigned AGE_W   = 2
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            deadline_i,
    input logic [FRAME_W-1:0]              deadline_frame_i,
    input logic                            halo_valid_i,
    input logic                            halo_used_i,
    input logic [FRAME_W-1:0]              halo_frame_i,
    input logic [BUFFERS-1:0]              buffer_valid_i,
    input logic [BUFFERS-1:0][FRAME_W-1:0] buffer_frame_i,
    input logic [BUFFERS-1:0]              buffer_seen_i,
    input logic [BUFFERS-1:0]              buffer_write_i,
    input logic                            arrival_used_i
);

  // A packet placed in a deadline cycle was there at that deadline, so its age starts at one.

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  logic [FRAME_W-1:0]            deadline_frame_q;
  logic [BUFFERS-1:0][AGE_W-1:0] age_d;
  logic [BUFFERS-1:0][AGE_W-1:0] age_q;
  logic [BUFFERS-1:0]            needed;
  logic                          needed_q;
  logic [BUFFERS-1:0]            beside;
  logic [BUFFERS-1:0]            beside_q;

  // Mark the stored packet that a deadline needs, and the young packets beside an arrival that
  // the deadline uses at once
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      needed[b] = deadline_i && buffer_valid_i[b] && buffer_frame_i[b] == deadline_frame_i;
      beside[b] = deadline_i && arrival_used_i && buffer_valid_i[b] &&
          buffer_frame_i[b] != deadline_frame_i && age_q[b] == '0;
    end
  end

  // Count the deadlines each stored packet has seen
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      age_d[b] = age_q[b];
      if (buffer_write_i[b]) begin
        age_d[b] = AGE_W'(deadline_i);
      end else if (deadline_i && buffer_valid_i[b] && age_q[b] != AGE_MAX) begin
        age_d[b] = age_q[b] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deadline_frame_q <= '0;
      age_q <= '0;
      needed_q <= 1'b0;
      beside_q <= '0;
    end else begin
      age_q <= age_d;
      needed_q <= |needed;
      beside_q <= beside;
      if (deadline_i) begin
        deadline_frame_q <= deadline_frame_i;
      end
    end
  end

`ifdef FSY_PROOF

  // One-expression forms for the proof
  HaloCarriesFrame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(halo_valid_i && halo_used_i) || halo_frame_i == deadline_frame_q);

  StoredPacketUsed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(halo_valid_i && needed_q) || halo_used_i);

  for (genvar b = 0; b < BUFFERS; b++) begin : g_proof_buffer
    HeldPastTwoDeadlines :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !buffer_valid_i[b] || age_q[b] < AGE_W'(2));

    // The port's own mark is checked too, which gives the engine the invariant it needs
    SeenMatchesAge :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !buffer_valid_i[b] || buffer_seen_i[b] == (age_q[b] != '0));

    NotOverwrittenBesideUsedArrival :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(beside[b] && buffer_write_i[b]));

    KeptBesideUsedArrival :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !beside_q[b] || buffer_valid_i[b]);

    // Reach a second deadline of a stored packet, so the freeing rule is not vacuous
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        cover (deadline_i && buffer_valid_i[b] && !buffer_write_i[b] && age_q[b] == AGE_W'(1));
        cover (beside[b]);
      end
    end
  end

  // Reach an arrival into full buffers in the cycle of a deadline that needs a stored packet
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (|needed && buffer_valid_i == '1 && buffer_write_i != '0);
    end
  end

`else

  // Concurrent forms for simulation
  `FSY_ASSERT(HaloCarriesFrame, halo_valid_i && halo_used_i |-> halo_frame_i == deadline_frame_q,
              clk_i, rst_ni)
  `FSY_ASSERT(StoredPacketUsed, |needed |=> halo_used_i, clk_i, rst_ni)

  for (genvar b = 0; b < BUFFERS; b++) begin : g_sim_buffer
    `FSY_ASSERT(HeldPastTwoDeadlines, buffer_valid_i[b] |-> age_q[b] < AGE_W'(2), clk_i, rst_ni)
    `FSY_ASSERT(SeenMatchesAge, buffer_valid_i[b] |-> buffer_seen_i[b] == (age_q[b] != '0), clk_i,
                rst_ni)
    `FSY_ASSERT(KeptBesideUsedArrival, beside[b] |-> !buffer_write_i[b] ##1 buffer_valid_i[b],
                clk_i, rst_ni)
    `FSY_COVER(SecondDeadlineReached,
               deadline_i && buffer_valid_i[b] && !buffer_write_i[b] && age_q[b] == AGE_W'(1),
               clk_i, rst_ni)
    `FSY_COVER(ArrivalUsedBesidePacket, beside[b], clk_i, rst_ni)
  end
  `FSY_COVER(ArrivalTakesFreedBuffer, |needed && buffer_valid_i == '1 && buffer_write_i != '0,
             clk_i, rst_ni)

`endif

endmodule

// Attach the checks to every receive port
bind fsy_share_rx fsy_share_rx_checks u_checks (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .deadline_i      (deadline_q),
    .deadline_frame_i(deadline_frame_q),
    .halo_valid_i    (halo_valid_o),
    .halo_used_i     (halo_used_q),
    .halo_frame_i    (halo_frame_q),
    .buffer_valid_i  (buffer_valid_q),
    .buffer_frame_i  ({buffer_q[1].frame, buffer_q[0].frame}),
    .buffer_seen_i   (buffer_seen_q),
    .buffer_write_i  (write),
    .arrival_used_i  (hit_new)
);
