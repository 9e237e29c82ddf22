// SECDED encoder

`include "fsy_assert.svh"

module fsy_secded_enc #(
    parameter  int unsigned DATA_W  = 32,
    localparam int unsigned CHECK_W = fsy_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] data_i,
    output logic [CHECK_W-1:0] check_o
);

  localparam fsy_secded_pkg::columns_t COLUMNS = fsy_secded_pkg::hsiao_columns(DATA_W);

  // Refuse widths beyond the construction table
  if (DATA_W > fsy_secded_pkg::MAX_DATA_W) begin : g_width_check
    $error("SECDED data width %0d exceeds %0d", DATA_W, fsy_secded_pkg::MAX_DATA_W);
  end

  // Sum the columns of the set data bits
  always_comb begin
    check_o = '0;
    for (int unsigned column = 0; column < DATA_W; column++) begin
      check_o ^= COLUMNS[column][CHECK_W-1:0] & {CHECK_W{data_i[column]}};
    end
  end

  `FSY_ASSERT_KNOWN_COMB(CheckKnown, data_i, check_o)

endmodule
