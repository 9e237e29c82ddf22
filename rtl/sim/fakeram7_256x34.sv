// Model of fakeram7_256x34

module fakeram7_256x34 #(
    localparam int unsigned DEPTH  = 256,
    localparam int unsigned WIDTH  = 34,
    localparam int unsigned ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  fsy_macro_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk_i (clk),
      .ce_i  (ce_in),
      .we_i  (we_in),
      .addr_i(addr_in),
      .wd_i  (wd_in),
      .rd_o  (rd_out)
  );

endmodule
