// Compactor test harness

`include "fsy_assert.svh"

module fsy_compactor_harness
  import fsy_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   start_i,
    input  logic          [ SLOT_W-1:0]            slot_i,
    input  logic                                   bank_i,
    input  logic                                   union_i,
    input  logic          [  TOL_W-1:0]            pos_tol_i,
    input  logic          [  TOL_W-1:0]            phi_tol_i,
    input  rseg_cell_t    [REGIONS-1:0][WIRES-1:0] rseg_i,
    output frame_ctl_t                             ctl_in_o,
    output logic                                   done_o,
    output frame_ctl_t                             ctl_o,
    output rseg_list_t    [REGIONS-1:0]            list_o,
    output region_flags_t                          flags_o
);

  logic       armed;
  logic       rst_n;
  frame_ctl_t ctl;

  // Hold the compactor in reset until the testbench first asserts it. Verilator starts from a random
  // clock and reset and can see a clock edge before the testbench drives either.
  initial armed = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      armed <= 1'b1;
    end
  end

  assign rst_n = rst_ni && armed;

  // Assemble the frame control
  always_comb begin
    ctl                      = '0;
    ctl.slot                 = slot_i;
    ctl.union_formed         = union_i;
    ctl.mask_bank            = bank_i;
    ctl.table_bank           = !bank_i;
    ctl.cfg                  = default_cfg();
    ctl.cfg.window.two_frame = union_i;
    ctl.cfg.window.pos_tol   = pos_tol_i;
    ctl.cfg.window.phi_tol   = phi_tol_i;
  end

  assign ctl_in_o = ctl;

  fsy_compactor u_compactor (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .start_i(start_i),
      .ctl_i  (ctl),
      .rseg_i (rseg_i),
      .done_o (done_o),
      .ctl_o  (ctl_o),
      .list_o (list_o),
      .flags_o(flags_o)
  );

  `FSY_ASSERT(ControlKnown, start_i |-> !$isunknown(ctl), clk_i, rst_n)

endmodule
