// Share packet CRC

package fsy_share_pkg;

  import fsy_pkg::BEAT_BITS;

  localparam int unsigned CRC_W = 32;
  localparam int unsigned MESSAGE_W = 2 * BEAT_BITS + CRC_W;
  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;

  typedef logic [CRC_W-1:0][MESSAGE_W-1:0] crc_matrix_t;

  // Run the reflected lane CRC register over a whole message, bit 0 first
  function automatic logic [CRC_W-1:0] crc_run(input logic [CRC_W-1:0] start,
                                               input logic [MESSAGE_W-1:0] message);
    logic [CRC_W-1:0] state;
    state = start;
    for (int i = 0; i < MESSAGE_W; i++) begin
      state = (state >> 1) ^ (POLY & {CRC_W{state[0] ^ message[i]}});
    end
    return state;
  endfunction

  // Find the message bits that each register bit sums, one message bit at a time from zero
  function automatic crc_matrix_t crc_matrix();
    crc_matrix_t matrix;
    logic [CRC_W-1:0] column;
    for (int k = 0; k < MESSAGE_W; k++) begin
      column = crc_run('0, MESSAGE_W'(1) << k);
      for (int i = 0; i < CRC_W; i++) begin
        matrix[i][k] = column[i];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t CRC_MATRIX = crc_matrix();
  localparam logic [CRC_W-1:0] CRC_START = crc_run('1, '0);

  // Sum a part of the message into the register as balanced trees. The register is linear, so the
  // parts of the beats, with CRC_START once, add up to the register after the whole message.
  function automatic logic [CRC_W-1:0] crc_part(input logic [MESSAGE_W-1:0] message);
    logic [CRC_W-1:0] part;
    for (int i = 0; i < CRC_W; i++) begin
      part[i] = ^(message & CRC_MATRIX[i]);
    end
    return part;
  endfunction

endpackage
