// Record formatter

`include "fsy_assert.svh"

module fsy_record_fmt
  import fsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Aligner
    input logic [TIME_W-1:0] now_i,
    input logic release_i,
    input frame_ctl_t ctl_i,
    input frame_info_t info_i,

    // Suppressors
    input logic seg_done_i,
    input frame_ctl_t seg_ctl_i,
    input logic [SUPERLAYERS-1:0][6:0] seg_count_i,

    // Compactor
    input logic region_done_i,
    input frame_ctl_t region_ctl_i,
    input region_flags_t region_flags_i,

    // Linker
    input logic link_done_i,
    input frame_ctl_t link_ctl_i,
    input link_flags_t link_flags_i,

    // Fitter
    input logic track_valid_i,
    input logic [3:0] track_index_i,
    input track_t track_i,
    input frame_ctl_t track_ctl_i,
    input logic fit_done_i,
    input frame_ctl_t fit_ctl_i,
    input fit_flags_t fit_flags_i,

    // Output FIFO
    output logic  beat_valid_o,
    output beat_t beat_o,

    // Frame summary
    output logic summary_valid_o,
    output summary_t summary_o,
    output logic [FRAME_W-1:0] summary_frame_o,
    output logic [STATUS_BEATS-1:0][BEAT_BITS-1:0] status_o,
    output logic [SLOT_W-1:0] summary_slot_o,
    output logic late_o
);

  assign beat_valid_o = 1'b0;
  assign beat_o = '0;
  assign summary_valid_o = 1'b0;
  assign summary_o = '0;
  assign summary_frame_o = '0;
  assign status_o = '0;
  assign summary_slot_o = '0;
  assign late_o = 1'b0;

endmodule
