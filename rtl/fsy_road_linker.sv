// Road linker

`include "fsy_assert.svh"

module fsy_road_linker
  import fsy_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  frame_ctl_t                          ctl_i,
    input  rseg_list_t  [          REGIONS-1:0] list_i,
    output logic                                match_valid_o,
    output match_t                              match_o,
    output logic        [$clog2(TRACK_CAP)-1:0] match_index_o,
    output logic                                done_o,
    output frame_ctl_t                          ctl_o,
    output link_flags_t                         flags_o,
    input  cfg_req_t                            cfg_req_i,
    output cfg_rsp_t                            cfg_rsp_o,
    input  scrub_req_t                          scrub_req_i,
    output logic                                scrub_ready_o,
    output scrub_rsp_t                          scrub_rsp_o,
    output logic                                init_done_o,
    output logic        [                  3:0] sec_count_o,
    output logic        [                  3:0] ded_count_o
);

  assign match_valid_o = 1'b0;
  assign match_o = '0;
  assign match_index_o = '0;
  assign done_o = 1'b0;
  assign ctl_o = '0;
  assign flags_o = '0;
  assign cfg_rsp_o = '0;
  assign scrub_ready_o = 1'b0;
  assign scrub_rsp_o = '0;
  assign init_done_o = 1'b0;
  assign sec_count_o = '0;
  assign ded_count_o = '0;

endmodule
