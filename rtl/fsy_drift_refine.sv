// Drift-time refinement

`include "fsy_assert.svh"

module fsy_drift_refine
  import fsy_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           release_i,
    input  frame_ctl_t                                     release_ctl_i,
    input  entry_list_t     [  LANES-1:0]                  entries_i,
    input  logic                                           list_done_i,
    input  frame_ctl_t                                     list_ctl_i,
    input  rseg_list_t      [REGIONS-1:0]                  list_i,
    input  shift_table_t    [        1:0]                  shift_i,
    input  nominal_table_t  [        1:0]                  nominal_i,
    input  distance_table_t [        1:0]                  distance_i,
    output logic                                           done_o,
    output frame_ctl_t                                     ctl_o,
    input  logic                                           corr_read_i,
    input  logic            [ SLOT_W-1:0]                  corr_slot_i,
    input  logic            [REGIONS-1:0][SEG_INDEX_W-1:0] corr_index_i,
    output rseg_corr_t      [REGIONS-1:0]                  corr_o
);

  // Placeholder until the refinement pipeline lands
  assign done_o = list_done_i;
  assign ctl_o  = list_ctl_i;
  assign corr_o = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, release_i, release_ctl_i, entries_i, list_i, shift_i,
                           nominal_i, distance_i, corr_read_i, corr_slot_i, corr_index_i};

endmodule
