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

    // Register file write, the payload held until the response is taken
    output logic                   write_req_o,
    output logic [AXIL_ADDR_W-1:0] write_addr_o,
    output logic [AXIL_DATA_W-1:0] write_wdata_o,
    output logic [            3:0] write_wstrb_o,
    input  logic                   write_rsp_valid_i,
    input  logic                   write_rsp_error_i,

    // Register file read, the address held until the response is taken
    output logic                   read_req_o,
    output logic [AXIL_ADDR_W-1:0] read_addr_o,
    input  logic                   read_rsp_valid_i,
    input  logic                   read_rsp_error_i,
    input  logic [AXIL_DATA_W-1:0] read_rsp_rdata_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                   aw_held_q;
  logic [AXIL_ADDR_W-1:0] write_addr_q;
  logic                   w_held_q;
  logic [AXIL_DATA_W-1:0] write_data_q;
  logic [            3:0] write_strb_q;
  logic                   write_req_q;
  logic                   bvalid_q;
  logic [            1:0] bresp_q;

  logic                   ar_held_q;
  logic [AXIL_ADDR_W-1:0] read_addr_q;
  logic                   read_req_q;
  logic                   rvalid_q;
  logic [AXIL_DATA_W-1:0] rdata_q;
  logic [            1:0] rresp_q;

  logic                   aw_take;
  logic                   w_take;
  logic                   b_take;
  logic                   ar_take;
  logic                   r_take;

  // Be ready while nothing is held. The reset input is the output register of the block's reset
  // synchronizer, so each ready stays a register output and a request waiting at reset release is
  // taken in the first cycle after.
  assign s_axil_awready_o = rst_ni && !aw_held_q;
  assign s_axil_wready_o = rst_ni && !w_held_q;
  assign s_axil_arready_o = rst_ni && !ar_held_q;

  // Take handshakes from the hold bits alone, which reset holds clear, so the reset input reaches
  // no data pin
  assign aw_take = s_axil_awvalid_i && !aw_held_q;
  assign w_take = s_axil_wvalid_i && !w_held_q;
  assign b_take = bvalid_q && s_axil_bready_i;
  assign ar_take = s_axil_arvalid_i && !ar_held_q;
  assign r_take = rvalid_q && s_axil_rready_i;

  // Write channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      write_addr_q <= '0;
      w_held_q <= 1'b0;
      write_data_q <= '0;
      write_strb_q <= '0;
      write_req_q <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q <= RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
        write_addr_q <= s_axil_awaddr_i;
      end else if (b_take) begin
        aw_held_q <= 1'b0;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
        write_data_q <= s_axil_wdata_i;
        write_strb_q <= s_axil_wstrb_i;
      end else if (b_take) begin
        w_held_q <= 1'b0;
      end

      // Request the write in the cycle after the later of its two handshakes
      write_req_q <= (aw_take || aw_held_q) && (w_take || w_held_q) && !(aw_held_q && w_held_q);

      if (write_rsp_valid_i) begin
        bvalid_q <= 1'b1;
        bresp_q  <= write_rsp_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (b_take) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // Read channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      read_addr_q <= '0;
      read_req_q <= 1'b0;
      rvalid_q <= 1'b0;
      rdata_q <= '0;
      rresp_q <= RESP_OKAY;
    end else begin
      if (ar_take) begin
        ar_held_q   <= 1'b1;
        read_addr_q <= s_axil_araddr_i;
      end else if (r_take) begin
        ar_held_q <= 1'b0;
      end
      read_req_q <= ar_take;
      if (read_rsp_valid_i) begin
        rvalid_q <= 1'b1;
        rdata_q  <= read_rsp_rdata_i;
        rresp_q  <= read_rsp_error_i ? RESP_SLVERR : RESP_OKAY;
      end else if (r_take) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign write_req_o = write_req_q;
  assign write_addr_o = write_addr_q;
  assign write_wdata_o = write_data_q;
  assign write_wstrb_o = write_strb_q;
  assign read_req_o = read_req_q;
  assign read_addr_o = read_addr_q;

  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = rresp_q;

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

  // Ready only while nothing is held, and again once the response is taken
  `FSY_ASSERT(AwReadyWhileFree, s_axil_awready_o |-> !aw_held_q && !s_axil_bvalid_o, clk_i, rst_ni)
  `FSY_ASSERT(WReadyWhileFree, s_axil_wready_o |-> !w_held_q && !s_axil_bvalid_o, clk_i, rst_ni)
  `FSY_ASSERT(ArReadyWhileFree, s_axil_arready_o |-> !ar_held_q && !s_axil_rvalid_o, clk_i, rst_ni)
  `FSY_ASSERT(WriteReadyAfterResponse,
              s_axil_bvalid_o && s_axil_bready_i |=> s_axil_awready_o && s_axil_wready_o, clk_i,
              rst_ni)
  `FSY_ASSERT(ReadReadyAfterResponse, s_axil_rvalid_o && s_axil_rready_i |=> s_axil_arready_o,
              clk_i, rst_ni)

  // Address and data held from the handshake until the response is taken
  `FSY_ASSERT(AwHeld, aw_held_q && !b_take |=> aw_held_q && $stable(write_addr_q), clk_i, rst_ni)
  `FSY_ASSERT(WHeld, w_held_q && !b_take |=> w_held_q && $stable({write_data_q, write_strb_q}),
              clk_i, rst_ni)
  `FSY_ASSERT(ArHeld, ar_held_q && !r_take |=> ar_held_q && $stable(read_addr_q), clk_i, rst_ni)

  // One request and one response per access
  `FSY_ASSERT(WriteRequestOnce, write_req_o |-> aw_held_q && w_held_q && !s_axil_bvalid_o, clk_i,
              rst_ni)
  `FSY_ASSERT(WriteRequestPulse, write_req_o |=> !write_req_o, clk_i, rst_ni)
  `FSY_ASSERT(ReadRequestOnce, read_req_o |-> ar_held_q && !s_axil_rvalid_o, clk_i, rst_ni)
  `FSY_ASSERT(WriteResponseExpected,
              write_rsp_valid_i |-> aw_held_q && w_held_q && !write_req_o && !s_axil_bvalid_o,
              clk_i, rst_ni)
  `FSY_ASSERT(ReadResponseExpected,
              read_rsp_valid_i |-> ar_held_q && !read_req_o && !s_axil_rvalid_o, clk_i, rst_ni)
  `FSY_ASSERT(BValidHolding, s_axil_bvalid_o |-> aw_held_q && w_held_q, clk_i, rst_ni)
  `FSY_ASSERT(RValidHolding, s_axil_rvalid_o |-> ar_held_q, clk_i, rst_ni)

  // Each access goes to the register file in the next cycle, and its answer to the port at the
  // next edge. These checks take the handshakes from the ports, whose readies are low until the
  // edge that ends the reset, so that no attempt starts at that edge.
  logic aw_handshake;
  logic w_handshake;
  logic ar_handshake;
  assign aw_handshake = s_axil_awvalid_i && s_axil_awready_o;
  assign w_handshake  = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_handshake = s_axil_arvalid_i && s_axil_arready_o;

  `FSY_ASSERT(WriteRequested,
              aw_handshake && (w_handshake || w_held_q) || w_handshake && aw_held_q |=> write_req_o,
              clk_i, rst_ni)
  `FSY_ASSERT(ReadRequested, ar_handshake |=> read_req_o, clk_i, rst_ni)
  `FSY_ASSERT(BValidFromResponse, write_rsp_valid_i |=> s_axil_bvalid_o, clk_i, rst_ni)
  `FSY_ASSERT(RValidFromResponse, read_rsp_valid_i |=> s_axil_rvalid_o, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(OutputsKnown, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o,
                                   s_axil_bvalid_o, s_axil_rvalid_o, write_req_o, read_req_o},
                    clk_i, rst_ni)

endmodule
