// Store scrubber

`include "fsy_assert.svh"

module fsy_scrubber
  import fsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control
    input logic       enable_i,
    input logic [7:0] interval_i,

    // Road store
    output scrub_req_t road_req_o,
    input  logic       road_ready_i,
    input  scrub_rsp_t road_rsp_i,

    // Coefficient store
    output scrub_req_t coef_req_o,
    input  logic       coef_ready_i,
    input  scrub_rsp_t coef_rsp_i,

    // Results
    output logic       sec_o,
    output logic       ded_o,
    output logic       log_valid_o,
    output log_entry_t log_o
);

  assign road_req_o = '0;
  assign coef_req_o = '0;
  assign sec_o = 1'b0;
  assign ded_o = 1'b0;
  assign log_valid_o = 1'b0;
  assign log_o = '0;

endmodule
