// Shift table

`include "fsy_assert.svh"

module fsy_shift_table
  import fsy_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  cfg_req_t           cfg_req_i,
    output cfg_rsp_t           cfg_rsp_o,
    output shift_table_t [1:0] table_o
);

  assign cfg_rsp_o = '0;
  assign table_o   = {default_shift_table(), default_shift_table()};

endmodule
