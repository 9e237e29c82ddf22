// Ring of three small blocks

`include "fsy_assert.svh"

module fsy_ring_tb
  import fsy_pkg::*;
#(
    parameter int unsigned LINK_DELAY = 2
) (
    input logic clk_i,
    input logic rst_ni,

    output logic [7:0] link_delay_o,

    input logic [LANES-1:0] b0_lane_valid_i,
    input logic [LANES-1:0][BEAT_BITS-1:0] b0_lane_data_i,

    output logic b0_m_axis_tvalid_o,
    input logic b0_m_axis_tready_i,
    output logic [BEAT_BITS-1:0] b0_m_axis_tdata_o,
    output logic [TUSER_W-1:0] b0_m_axis_tuser_o,
    output logic b0_m_axis_tlast_o,

    input logic b0_s_axil_awvalid_i,
    output logic b0_s_axil_awready_o,
    input logic [AXIL_ADDR_W-1:0] b0_s_axil_awaddr_i,
    input logic [2:0] b0_s_axil_awprot_i,
    input logic b0_s_axil_wvalid_i,
    output logic b0_s_axil_wready_o,
    input logic [AXIL_DATA_W-1:0] b0_s_axil_wdata_i,
    input logic [3:0] b0_s_axil_wstrb_i,
    output logic b0_s_axil_bvalid_o,
    input logic b0_s_axil_bready_i,
    output logic [1:0] b0_s_axil_bresp_o,
    input logic b0_s_axil_arvalid_i,
    output logic b0_s_axil_arready_o,
    input logic [AXIL_ADDR_W-1:0] b0_s_axil_araddr_i,
    input logic [2:0] b0_s_axil_arprot_i,
    output logic b0_s_axil_rvalid_o,
    input logic b0_s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] b0_s_axil_rdata_o,
    output logic [1:0] b0_s_axil_rresp_o,

    output logic b0_irq_o,

    output logic b0_share_lower_valid_o,
    output logic [BEAT_BITS-1:0] b0_share_lower_data_o,
    output logic b0_share_upper_valid_o,
    output logic [BEAT_BITS-1:0] b0_share_upper_data_o,

    // Cluster lane, low while the bench leaves it undriven
    input tri0 logic b0_calo_valid_i,
    input tri0 logic [BEAT_BITS-1:0] b0_calo_data_i,

    input logic [LANES-1:0] b1_lane_valid_i,
    input logic [LANES-1:0][BEAT_BITS-1:0] b1_lane_data_i,

    output logic b1_m_axis_tvalid_o,
    input logic b1_m_axis_tready_i,
    output logic [BEAT_BITS-1:0] b1_m_axis_tdata_o,
    output logic [TUSER_W-1:0] b1_m_axis_tuser_o,
    output logic b1_m_axis_tlast_o,

    input logic b1_s_axil_awvalid_i,
    output logic b1_s_axil_awready_o,
    input logic [AXIL_ADDR_W-1:0] b1_s_axil_awaddr_i,
    input logic [2:0] b1_s_axil_awprot_i,
    input logic b1_s_axil_wvalid_i,
    output logic b1_s_axil_wready_o,
    input logic [AXIL_DATA_W-1:0] b1_s_axil_wdata_i,
    input logic [3:0] b1_s_axil_wstrb_i,
    output logic b1_s_axil_bvalid_o,
    input logic b1_s_axil_bready_i,
    output logic [1:0] b1_s_axil_bresp_o,
    input logic b1_s_axil_arvalid_i,
    output logic b1_s_axil_arready_o,
    input logic [AXIL_ADDR_W-1:0] b1_s_axil_araddr_i,
    input logic [2:0] b1_s_axil_arprot_i,
    output logic b1_s_axil_rvalid_o,
    input logic b1_s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] b1_s_axil_rdata_o,
    output logic [1:0] b1_s_axil_rresp_o,

    output logic b1_irq_o,

    output logic b1_share_lower_valid_o,
    output logic [BEAT_BITS-1:0] b1_share_lower_data_o,
    output logic b1_share_upper_valid_o,
    output logic [BEAT_BITS-1:0] b1_share_upper_data_o,

    // Cluster lane, low while the bench leaves it undriven
    input tri0 logic b1_calo_valid_i,
    input tri0 logic [BEAT_BITS-1:0] b1_calo_data_i,

    input logic [LANES-1:0] b2_lane_valid_i,
    input logic [LANES-1:0][BEAT_BITS-1:0] b2_lane_data_i,

    output logic b2_m_axis_tvalid_o,
    input logic b2_m_axis_tready_i,
    output logic [BEAT_BITS-1:0] b2_m_axis_tdata_o,
    output logic [TUSER_W-1:0] b2_m_axis_tuser_o,
    output logic b2_m_axis_tlast_o,

    input logic b2_s_axil_awvalid_i,
    output logic b2_s_axil_awready_o,
    input logic [AXIL_ADDR_W-1:0] b2_s_axil_awaddr_i,
    input logic [2:0] b2_s_axil_awprot_i,
    input logic b2_s_axil_wvalid_i,
    output logic b2_s_axil_wready_o,
    input logic [AXIL_DATA_W-1:0] b2_s_axil_wdata_i,
    input logic [3:0] b2_s_axil_wstrb_i,
    output logic b2_s_axil_bvalid_o,
    input logic b2_s_axil_bready_i,
    output logic [1:0] b2_s_axil_bresp_o,
    input logic b2_s_axil_arvalid_i,
    output logic b2_s_axil_arready_o,
    input logic [AXIL_ADDR_W-1:0] b2_s_axil_araddr_i,
    input logic [2:0] b2_s_axil_arprot_i,
    output logic b2_s_axil_rvalid_o,
    input logic b2_s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] b2_s_axil_rdata_o,
    output logic [1:0] b2_s_axil_rresp_o,

    output logic b2_irq_o,

    output logic b2_share_lower_valid_o,
    output logic [BEAT_BITS-1:0] b2_share_lower_data_o,
    output logic b2_share_upper_valid_o,
    output logic [BEAT_BITS-1:0] b2_share_upper_data_o,

    // Cluster lane, low while the bench leaves it undriven
    input tri0 logic b2_calo_valid_i,
    input tri0 logic [BEAT_BITS-1:0] b2_calo_data_i
);

  localparam int unsigned Blocks = 3;

  logic [Blocks-1:0]                lower_send_valid;
  logic [Blocks-1:0][BEAT_BITS-1:0] lower_send_data;
  logic [Blocks-1:0]                upper_send_valid;
  logic [Blocks-1:0][BEAT_BITS-1:0] upper_send_data;
  logic [Blocks-1:0]                lower_recv_valid;
  logic [Blocks-1:0][BEAT_BITS-1:0] lower_recv_data;
  logic [Blocks-1:0]                upper_recv_valid;
  logic [Blocks-1:0][BEAT_BITS-1:0] upper_recv_data;

  assign link_delay_o = 8'(LINK_DELAY);

  // Blocks
  fsy_top u_block0 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lane_valid_i(b0_lane_valid_i),
      .lane_data_i(b0_lane_data_i),
      .m_axis_tvalid_o(b0_m_axis_tvalid_o),
      .m_axis_tready_i(b0_m_axis_tready_i),
      .m_axis_tdata_o(b0_m_axis_tdata_o),
      .m_axis_tuser_o(b0_m_axis_tuser_o),
      .m_axis_tlast_o(b0_m_axis_tlast_o),
      .s_axil_awvalid_i(b0_s_axil_awvalid_i),
      .s_axil_awready_o(b0_s_axil_awready_o),
      .s_axil_awaddr_i(b0_s_axil_awaddr_i),
      .s_axil_awprot_i(b0_s_axil_awprot_i),
      .s_axil_wvalid_i(b0_s_axil_wvalid_i),
      .s_axil_wready_o(b0_s_axil_wready_o),
      .s_axil_wdata_i(b0_s_axil_wdata_i),
      .s_axil_wstrb_i(b0_s_axil_wstrb_i),
      .s_axil_bvalid_o(b0_s_axil_bvalid_o),
      .s_axil_bready_i(b0_s_axil_bready_i),
      .s_axil_bresp_o(b0_s_axil_bresp_o),
      .s_axil_arvalid_i(b0_s_axil_arvalid_i),
      .s_axil_arready_o(b0_s_axil_arready_o),
      .s_axil_araddr_i(b0_s_axil_araddr_i),
      .s_axil_arprot_i(b0_s_axil_arprot_i),
      .s_axil_rvalid_o(b0_s_axil_rvalid_o),
      .s_axil_rready_i(b0_s_axil_rready_i),
      .s_axil_rdata_o(b0_s_axil_rdata_o),
      .s_axil_rresp_o(b0_s_axil_rresp_o),
      .irq_o(b0_irq_o),
      .share_lower_valid_o(lower_send_valid[0]),
      .share_lower_data_o(lower_send_data[0]),
      .share_upper_valid_o(upper_send_valid[0]),
      .share_upper_data_o(upper_send_data[0]),
      .share_lower_valid_i(lower_recv_valid[0]),
      .share_lower_data_i(lower_recv_data[0]),
      .share_upper_valid_i(upper_recv_valid[0]),
      .share_upper_data_i(upper_recv_data[0]),
      .calo_valid_i(b0_calo_valid_i),
      .calo_data_i(b0_calo_data_i)
  );

  assign b0_share_lower_valid_o = lower_send_valid[0];
  assign b0_share_lower_data_o  = lower_send_data[0];
  assign b0_share_upper_valid_o = upper_send_valid[0];
  assign b0_share_upper_data_o  = upper_send_data[0];

  fsy_top u_block1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lane_valid_i(b1_lane_valid_i),
      .lane_data_i(b1_lane_data_i),
      .m_axis_tvalid_o(b1_m_axis_tvalid_o),
      .m_axis_tready_i(b1_m_axis_tready_i),
      .m_axis_tdata_o(b1_m_axis_tdata_o),
      .m_axis_tuser_o(b1_m_axis_tuser_o),
      .m_axis_tlast_o(b1_m_axis_tlast_o),
      .s_axil_awvalid_i(b1_s_axil_awvalid_i),
      .s_axil_awready_o(b1_s_axil_awready_o),
      .s_axil_awaddr_i(b1_s_axil_awaddr_i),
      .s_axil_awprot_i(b1_s_axil_awprot_i),
      .s_axil_wvalid_i(b1_s_axil_wvalid_i),
      .s_axil_wready_o(b1_s_axil_wready_o),
      .s_axil_wdata_i(b1_s_axil_wdata_i),
      .s_axil_wstrb_i(b1_s_axil_wstrb_i),
      .s_axil_bvalid_o(b1_s_axil_bvalid_o),
      .s_axil_bready_i(b1_s_axil_bready_i),
      .s_axil_bresp_o(b1_s_axil_bresp_o),
      .s_axil_arvalid_i(b1_s_axil_arvalid_i),
      .s_axil_arready_o(b1_s_axil_arready_o),
      .s_axil_araddr_i(b1_s_axil_araddr_i),
      .s_axil_arprot_i(b1_s_axil_arprot_i),
      .s_axil_rvalid_o(b1_s_axil_rvalid_o),
      .s_axil_rready_i(b1_s_axil_rready_i),
      .s_axil_rdata_o(b1_s_axil_rdata_o),
      .s_axil_rresp_o(b1_s_axil_rresp_o),
      .irq_o(b1_irq_o),
      .share_lower_valid_o(lower_send_valid[1]),
      .share_lower_data_o(lower_send_data[1]),
      .share_upper_valid_o(upper_send_valid[1]),
      .share_upper_data_o(upper_send_data[1]),
      .share_lower_valid_i(lower_recv_valid[1]),
      .share_lower_data_i(lower_recv_data[1]),
      .share_upper_valid_i(upper_recv_valid[1]),
      .share_upper_data_i(upper_recv_data[1]),
      .calo_valid_i(b1_calo_valid_i),
      .calo_data_i(b1_calo_data_i)
  );

  assign b1_share_lower_valid_o = lower_send_valid[1];
  assign b1_share_lower_data_o  = lower_send_data[1];
  assign b1_share_upper_valid_o = upper_send_valid[1];
  assign b1_share_upper_data_o  = upper_send_data[1];

  fsy_top u_block2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lane_valid_i(b2_lane_valid_i),
      .lane_data_i(b2_lane_data_i),
      .m_axis_tvalid_o(b2_m_axis_tvalid_o),
      .m_axis_tready_i(b2_m_axis_tready_i),
      .m_axis_tdata_o(b2_m_axis_tdata_o),
      .m_axis_tuser_o(b2_m_axis_tuser_o),
      .m_axis_tlast_o(b2_m_axis_tlast_o),
      .s_axil_awvalid_i(b2_s_axil_awvalid_i),
      .s_axil_awready_o(b2_s_axil_awready_o),
      .s_axil_awaddr_i(b2_s_axil_awaddr_i),
      .s_axil_awprot_i(b2_s_axil_awprot_i),
      .s_axil_wvalid_i(b2_s_axil_wvalid_i),
      .s_axil_wready_o(b2_s_axil_wready_o),
      .s_axil_wdata_i(b2_s_axil_wdata_i),
      .s_axil_wstrb_i(b2_s_axil_wstrb_i),
      .s_axil_bvalid_o(b2_s_axil_bvalid_o),
      .s_axil_bready_i(b2_s_axil_bready_i),
      .s_axil_bresp_o(b2_s_axil_bresp_o),
      .s_axil_arvalid_i(b2_s_axil_arvalid_i),
      .s_axil_arready_o(b2_s_axil_arready_o),
      .s_axil_araddr_i(b2_s_axil_araddr_i),
      .s_axil_arprot_i(b2_s_axil_arprot_i),
      .s_axil_rvalid_o(b2_s_axil_rvalid_o),
      .s_axil_rready_i(b2_s_axil_rready_i),
      .s_axil_rdata_o(b2_s_axil_rdata_o),
      .s_axil_rresp_o(b2_s_axil_rresp_o),
      .irq_o(b2_irq_o),
      .share_lower_valid_o(lower_send_valid[2]),
      .share_lower_data_o(lower_send_data[2]),
      .share_upper_valid_o(upper_send_valid[2]),
      .share_upper_data_o(upper_send_data[2]),
      .share_lower_valid_i(lower_recv_valid[2]),
      .share_lower_data_i(lower_recv_data[2]),
      .share_upper_valid_i(upper_recv_valid[2]),
      .share_upper_data_i(upper_recv_data[2]),
      .calo_valid_i(b2_calo_valid_i),
      .calo_data_i(b2_calo_data_i)
  );

  assign b2_share_lower_valid_o = lower_send_valid[2];
  assign b2_share_lower_data_o  = lower_send_data[2];
  assign b2_share_upper_valid_o = upper_send_valid[2];
  assign b2_share_upper_data_o  = upper_send_data[2];

  // Links around the ring
  for (genvar b = 0; b < Blocks; b++) begin : g_link
    localparam int unsigned Above = (b + 1) % Blocks;
    localparam int unsigned Below = (b + Blocks - 1) % Blocks;

    fsy_ring_link #(
        .DELAY(LINK_DELAY)
    ) u_up (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(upper_send_valid[b]),
        .data_i (upper_send_data[b]),
        .valid_o(lower_recv_valid[Above]),
        .data_o (lower_recv_data[Above])
    );

    fsy_ring_link #(
        .DELAY(LINK_DELAY)
    ) u_down (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lower_send_valid[b]),
        .data_i (lower_send_data[b]),
        .valid_o(upper_recv_valid[Below]),
        .data_o (upper_recv_data[Below])
    );
  end

  `FSY_ASSERT_KNOWN(SendKnown, {lower_send_valid, upper_send_valid}, clk_i, rst_ni)

endmodule
