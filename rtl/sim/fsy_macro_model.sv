// Single-port macro model

`include "fsy_assert.svh"

module fsy_macro_model #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wd_i,
    output logic [ WIDTH-1:0] rd_o
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Read the stored word, then write over it
  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem[addr_i] <= wd_i;
      end
      rd_o <= mem[addr_i];
    end
  end

  `FSY_ASSERT_KNOWN(AccessKnown, ce_i ? {we_i, addr_i} : '0, clk_i, 1'b1)

endmodule
