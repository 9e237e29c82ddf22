// SECDED decoder

`include "fsy_assert.svh"

module fsy_secded_dec #(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = fsy_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    input  logic [CHECK_W-1:0] check_i,
    output logic [ DATA_W-1:0] data_o,
    output logic               single_o,
    output logic               double_o
);

  localparam fsy_secded_pkg::columns_t COLUMNS = fsy_secded_pkg::hsiao_columns(DATA_W);

  logic [CHECK_W-1:0] expected;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;
  logic [CHECK_W-1:0] check_hit;

  // Form the syndrome
  fsy_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encoder (
      .data_i (data_i),
      .check_o(expected)
  );

  assign syndrome = expected ^ check_i;

  // Match the syndrome against every data column
  always_comb begin
    for (int unsigned column = 0; column < DATA_W; column++) begin
      flip[column] = syndrome == COLUMNS[column][CHECK_W-1:0];
    end
  end

  // Match the syndrome against every check bit
  always_comb begin
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      check_hit[row] = syndrome == (CHECK_W'(1) << row);
    end
  end

  // Correct one data bit, or accept a single check bit error as is
  assign data_o   = data_i ^ flip;
  assign single_o = |flip || |check_hit;
  assign double_o = |syndrome && !single_o;

  `FSY_ASSERT_KNOWN_COMB(OutputsKnown, {data_i, check_i}, {data_o, single_o, double_o})

endmodule
