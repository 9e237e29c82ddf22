// AXI-Lite slave

`include "fsy_assert.svh"

module fsy_axil_slave
  import fsy_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Write address and data
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [            3:0] s_axil_wstrb_i,

    // Write response
    output logic       s_axil_bvalid_o,
    input  logic       s_axil_bready_i,
    output logic [1:0] s_axil_bresp_o,

    // Read address
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,

    // Read data
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,

    // Register file request, one at a time
    output logic                   req_valid_o,
    output logic                   req_write_o,
    output logic [AXIL_ADDR_W-1:0] req_addr_o,
    output logic [AXIL_DATA_W-1:0] req_wdata_o,
    output logic [            3:0] req_wstrb_o,
    input  logic                   rsp_valid_i,
    input  logic                   rsp_error_i,
    input  logic [AXIL_DATA_W-1:0] rsp_rdata_i
);

  assign s_axil_awready_o = 1'b0;
  assign s_axil_wready_o = 1'b0;
  assign s_axil_bvalid_o = 1'b0;
  assign s_axil_bresp_o = '0;
  assign s_axil_arready_o = 1'b0;
  assign s_axil_rvalid_o = 1'b0;
  assign s_axil_rdata_o = '0;
  assign s_axil_rresp_o = '0;
  assign req_valid_o = 1'b0;
  assign req_write_o = 1'b0;
  assign req_addr_o = '0;
  assign req_wdata_o = '0;
  assign req_wstrb_o = '0;

endmodule
