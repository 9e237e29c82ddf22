// Share receive port checks

`include "fsy_assert.svh"

module fsy_share_rx_checks
  import fsy_pkg::*;
#(
    localparam int unsigned BUFFERS = 2,
    localparam int unsigned AGE_W   = 2
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               deadline_i,
    input logic [FRAME_W-1:0] deadline_frame_i,
    input logic               halo_valid_i,
    input logic               halo_used_i,
    input logic [FRAME_W-1:0] halo_frame_i,
    input logic [BUFFERS-1:0] buffer_valid_i,
    input logic [BUFFERS-1:0] buffer_write_i
);

  // A packet placed in a deadline cycle was there at that deadline, so its age starts at one.

  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  logic [FRAME_W-1:0]            deadline_frame_q;
  logic [BUFFERS-1:0][AGE_W-1:0] age_d;
  logic [BUFFERS-1:0][AGE_W-1:0] age_q;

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
    end else begin
      age_q <= age_d;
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

  for (genvar b = 0; b < BUFFERS; b++) begin : g_proof_buffer
    HeldPastTwoDeadlines :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !buffer_valid_i[b] || age_q[b] < AGE_W'(2));

    // Reach a second deadline of a stored packet, so the freeing rule is not vacuous
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        cover (deadline_i && buffer_valid_i[b] && !buffer_write_i[b] && age_q[b] == AGE_W'(1));
      end
    end
  end

`else

  // Concurrent forms for simulation
  `FSY_ASSERT(HaloCarriesFrame, halo_valid_i && halo_used_i |-> halo_frame_i == deadline_frame_q,
              clk_i, rst_ni)

  for (genvar b = 0; b < BUFFERS; b++) begin : g_sim_buffer
    `FSY_ASSERT(HeldPastTwoDeadlines, buffer_valid_i[b] |-> age_q[b] < AGE_W'(2), clk_i, rst_ni)
    `FSY_COVER(SecondDeadlineReached,
               deadline_i && buffer_valid_i[b] && !buffer_write_i[b] && age_q[b] == AGE_W'(1),
               clk_i, rst_ni)
  end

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
    .buffer_write_i  (write)
);
