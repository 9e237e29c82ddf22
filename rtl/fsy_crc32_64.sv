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

  logic [CRC_W-1:0] crc_d;
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] running;

  // Hold the finished value, so the running state is its complement
  assign running = clear_i ? INIT : ~crc_q;

  always_comb begin
    crc_d = crc_q;
    if (valid_i) begin
      crc_d = ~advance(running, data_i);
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
