// CRC-32 over 64-bit beats

`include "fsy_assert.svh"

module fsy_crc32_64 #(
    localparam int unsigned DATA_W = 64,
    localparam int unsigned CRC_W  = 32
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              valid_i,
    input  logic [DATA_W-1:0] data_i,
    output logic [ CRC_W-1:0] crc_o
);

  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] INIT = 32'hFFFF_FFFF;

  // Advance the reflected register by one beat, bit 0 first
  function automatic logic [CRC_W-1:0] advance(input logic [CRC_W-1:0] state,
                                               input logic [DATA_W-1:0] data);
    logic [CRC_W-1:0] next;
    next = state;
    for (int i = 0; i < DATA_W; i++) begin
      next = (next >> 1) ^ (POLY & {CRC_W{next[0] ^ data[i]}});
    end
    return next;
  endfunction

  // Find the state and beat bits that each bit of a step reads
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_rows_t;
  typedef logic [CRC_W-1:0][DATA_W-1:0] data_rows_t;

  function automatic state_rows_t state_rows();
    state_rows_t             rows;
    logic        [CRC_W-1:0] unit;
    logic        [CRC_W-1:0] image;
    for (int column = 0; column < CRC_W; column++) begin
      unit = '0;
      unit[column] = 1'b1;
      image = advance(unit, '0);
      for (int row = 0; row < CRC_W; row++) begin
        rows[row][column] = image[row];
      end
    end
    return rows;
  endfunction

  function automatic data_rows_t data_rows();
    data_rows_t              rows;
    logic       [DATA_W-1:0] unit;
    logic       [ CRC_W-1:0] image;
    for (int column = 0; column < DATA_W; column++) begin
      unit = '0;
      unit[column] = 1'b1;
      image = advance('0, unit);
      for (int row = 0; row < CRC_W; row++) begin
        rows[row][column] = image[row];
      end
    end
    return rows;
  endfunction

  localparam logic [CRC_W-1:0] INIT_STEP = advance(INIT, '0);
  localparam state_rows_t STATE_ROWS = state_rows();
  localparam data_rows_t DATA_ROWS = data_rows();

  logic [CRC_W-1:0] crc_d;
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] state_step;
  logic [CRC_W-1:0] data_step;

  // Advance the state and the beat apart, since the step is linear. Each bit is the parity of the
  // bits it reads, which builds as a tree, where the step written bit by bit built as a chain. The
  // clear and valid inputs decode the beat itself, so they only choose between the finished terms.
  // The register holds the finished value, so the running state is its complement.
  always_comb begin
    for (int row = 0; row < CRC_W; row++) begin
      state_step[row] = clear_i ? INIT_STEP[row] : ^(~crc_q & STATE_ROWS[row]);
      data_step[row]  = ^(data_i & DATA_ROWS[row]);
    end
  end

  always_comb begin
    crc_d = crc_q;
    if (valid_i) begin
      crc_d = ~(state_step ^ data_step);
    end else if (clear_i) begin
      crc_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '0;
    end else begin
      crc_q <= crc_d;
    end
  end

  assign crc_o = crc_q;

  `FSY_ASSERT_KNOWN(ControlKnown, {clear_i, valid_i}, clk_i, rst_ni)
  `FSY_ASSERT_KNOWN(DataKnown, valid_i ? data_i : '0, clk_i, rst_ni)

endmodule
