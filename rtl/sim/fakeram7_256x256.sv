// Model of fakeram7_256x256

`include "fsy_assert.svh"

module fakeram7_256x256 #(
    localparam int unsigned DEPTH  = 256,
    localparam int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Read the stored word, then write over it
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end
  end

  `FSY_ASSERT_KNOWN(AccessKnown, ce_in ? {we_in, addr_in} : '0, clk, 1'b1)

endmodule
