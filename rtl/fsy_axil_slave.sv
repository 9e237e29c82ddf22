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

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                   write_busy_q;
  logic                   write_pending_q;
  logic [AXIL_ADDR_W-1:0] write_addr_q;
  logic [AXIL_DATA_W-1:0] write_data_q;
  logic [            3:0] write_strb_q;
  logic                   bvalid_q;
  logic [            1:0] bresp_q;

  logic                   read_busy_q;
  logic                   read_pending_q;
  logic [AXIL_ADDR_W-1:0] read_addr_q;
  logic                   rvalid_q;
  logic [AXIL_DATA_W-1:0] rdata_q;
  logic [            1:0] rresp_q;

  logic                   inflight_q;
  logic                   inflight_write_q;
  logic [AXIL_ADDR_W-1:0] req_addr_d;
  logic [AXIL_ADDR_W-1:0] req_addr_q;

  logic                   write_accept;
  logic                   read_accept;
  logic                   issue_free;
  logic                   issue_write;
  logic                   issue_read;

  // Accept a write with both channels valid, and nothing while in reset. The reset input is
  // used as data here so that a request waiting at reset release is taken in the first cycle.
  assign write_accept = rst_ni && s_axil_awvalid_i && s_axil_wvalid_i && !write_busy_q;
  assign read_accept = rst_ni && s_axil_arvalid_i && !read_busy_q;

  assign s_axil_awready_o = write_accept;
  assign s_axil_wready_o = write_accept;
  assign s_axil_arready_o = read_accept;

  // Issue one request at a time, the write first
  assign issue_free = !inflight_q || rsp_valid_i;
  assign issue_write = write_pending_q && issue_free;
  assign issue_read = read_pending_q && !write_pending_q && issue_free;

  assign req_valid_o = issue_write || issue_read;
  assign req_write_o = write_pending_q;
  assign req_addr_o = req_addr_q;
  assign req_wdata_o = write_data_q;
  assign req_wstrb_o = write_strb_q;

  // Write channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_busy_q <= 1'b0;
      write_pending_q <= 1'b0;
      write_addr_q <= '0;
      write_data_q <= '0;
      write_strb_q <= '0;
      bvalid_q <= 1'b0;
      bresp_q <= RESP_OKAY;
    end else begin
      if (write_accept) begin
        write_busy_q <= 1'b1;
        write_pending_q <= 1'b1;
        write_addr_q <= s_axil_awaddr_i;
        write_data_q <= s_axil_wdata_i;
        write_strb_q <= s_axil_wstrb_i;
      end else if (issue_write) begin
        write_pending_q <= 1'b0;
      end
      if (rsp_valid_i && inflight_write_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= rsp_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (bvalid_q && s_axil_bready_i) begin
        bvalid_q <= 1'b0;
        write_busy_q <= 1'b0;
      end
    end
  end

  // Read channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= 1'b0;
      read_pending_q <= 1'b0;
      read_addr_q <= '0;
      rvalid_q <= 1'b0;
      rdata_q <= '0;
      rresp_q <= RESP_OKAY;
    end else begin
      if (read_accept) begin
        read_busy_q <= 1'b1;
        read_pending_q <= 1'b1;
        read_addr_q <= s_axil_araddr_i;
      end else if (issue_read) begin
        read_pending_q <= 1'b0;
      end
      if (rsp_valid_i && !inflight_write_q) begin
        rvalid_q <= 1'b1;
        rdata_q  <= rsp_rdata_i;
        rresp_q  <= rsp_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (rvalid_q && s_axil_rready_i) begin
        rvalid_q <= 1'b0;
        read_busy_q <= 1'b0;
      end
    end
  end

  // Hold the address of the next request in a register of its own, chosen from the next states
  // of the channels, since the register file decodes it over a long path
  always_comb begin
    logic                   write_pending;
    logic [AXIL_ADDR_W-1:0] write_addr;
    logic [AXIL_ADDR_W-1:0] read_addr;
    write_pending = write_accept || write_pending_q && !issue_write;
    write_addr = write_accept ? s_axil_awaddr_i : write_addr_q;
    read_addr = read_accept ? s_axil_araddr_i : read_addr_q;
    req_addr_d = write_pending ? write_addr : read_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_addr_q <= '0;
    end else begin
      req_addr_q <= req_addr_d;
    end
  end

  // Track the request in the register file
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
      inflight_write_q <= 1'b0;
    end else if (req_valid_o) begin
      inflight_q <= 1'b1;
      inflight_write_q <= req_write_o;
    end else if (rsp_valid_i) begin
      inflight_q <= 1'b0;
    end
  end

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o  = bresp_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o  = rdata_q;
  assign s_axil_rresp_o  = rresp_q;

  // Protection is ignored
  logic [5:0] unused_prot;
  assign unused_prot = {s_axil_awprot_i, s_axil_arprot_i};

  // Master holds each valid and its payload until ready
  `FSY_ASSUME(AwValidHeld, s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i, clk_i,
              rst_ni)
  `FSY_ASSUME(AwAddrStable, s_axil_awvalid_i && !s_axil_awready_o |=> $stable(s_axil_awaddr_i),
              clk_i, rst_ni)
  `FSY_ASSUME(WValidHeld, s_axil_wvalid_i && !s_axil_wready_o |=> s_axil_wvalid_i, clk_i, rst_ni)
  `FSY_ASSUME(WDataStable, s_axil_wvalid_i && !s_axil_wready_o |=> $stable({s_axil_wdata_i,
                                                                            s_axil_wstrb_i}),
              clk_i, rst_ni)
  `FSY_ASSUME(ArValidHeld, s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i, clk_i,
              rst_ni)
  `FSY_ASSUME(ArAddrStable, s_axil_arvalid_i && !s_axil_arready_o |=> $stable(s_axil_araddr_i),
              clk_i, rst_ni)

  // Responses hold until taken
  `FSY_ASSERT(BValidHeld, s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable
                          (s_axil_bresp_o), clk_i, rst_ni)
  `FSY_ASSERT(RValidHeld, s_axil_rvalid_o && !s_axil_rready_i |=> s_axil_rvalid_o && $stable
                          ({s_axil_rdata_o, s_axil_rresp_o}), clk_i, rst_ni)

  // The held address is the one of the pending channel
  `FSY_ASSERT(AddressOfPending, req_addr_q == (write_pending_q ? write_addr_q : read_addr_q),
              clk_i, rst_ni)

  // One write and one read outstanding
  `FSY_ASSERT(AwWTogether, s_axil_awready_o == s_axil_wready_o, clk_i, rst_ni)
  `FSY_ASSERT(OneWrite, s_axil_awready_o |-> !write_busy_q && !s_axil_bvalid_o, clk_i, rst_ni)
  `FSY_ASSERT(OneRead, s_axil_arready_o |-> !read_busy_q && !s_axil_rvalid_o, clk_i, rst_ni)
  `FSY_ASSERT(OneRequest, req_valid_o |-> !inflight_q || rsp_valid_i, clk_i, rst_ni)
  `FSY_ASSERT(ResponseExpected, rsp_valid_i |-> inflight_q, clk_i, rst_ni)
  `FSY_ASSERT(BValidBusy, s_axil_bvalid_o |-> write_busy_q && !write_pending_q, clk_i, rst_ni)
  `FSY_ASSERT(RValidBusy, s_axil_rvalid_o |-> read_busy_q && !read_pending_q, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {s_axil_awready_o, s_axil_arready_o, s_axil_bvalid_o,
                                   s_axil_rvalid_o, req_valid_o}, clk_i, rst_ni)

endmodule
