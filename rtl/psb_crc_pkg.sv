// CRC-32C (Castagnoli), reflected, over bytes in stream order
package psb_crc_pkg;

  localparam logic [31:0] CRC32C_POLY = 32'h82F6_3B78;
  localparam logic [31:0] CRC32C_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC32C_XOROUT = 32'hFFFF_FFFF;
  localparam int CRC_BEAT_IN_W = 32 + 64;

  function automatic logic [31:0] crc32c_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] state;
    state = crc ^ {24'd0, data};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      state = (state >> 1) ^ (CRC32C_POLY & {32{state[0]}});
    end
    return state;
  endfunction

  // Row k selects the bits of {data, crc} that make bit k of the CRC after
  // one beat. The rows come from the bytewise update on unit vectors, and
  // they give crc32c_beat a flat XOR tree per bit instead of 64 chained steps.
  function automatic logic [31:0][CRC_BEAT_IN_W-1:0] crc32c_beat_masks();
    logic [31:0][CRC_BEAT_IN_W-1:0] masks;
    logic [CRC_BEAT_IN_W-1:0] unit;
    logic [31:0] state;
    for (int column = 0; column < CRC_BEAT_IN_W; column++) begin
      unit  = CRC_BEAT_IN_W'(1) << column;
      state = unit[31:0];
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        state = crc32c_byte(state, unit[32+8*byte_index+:8]);
      end
      for (int row = 0; row < 32; row++) begin
        masks[row][column] = state[row];
      end
    end
    return masks;
  endfunction

  localparam logic [31:0][CRC_BEAT_IN_W-1:0] CRC32C_BEAT_MASKS = crc32c_beat_masks();

  // byte 0 is bits [7:0] and goes in first
  function automatic logic [31:0] crc32c_beat(logic [31:0] crc, logic [63:0] data);
    logic [31:0] result;
    for (int row = 0; row < 32; row++) begin
      result[row] = ^(CRC32C_BEAT_MASKS[row] &{data, crc});
    end
    return result;
  endfunction

  function automatic logic [31:0] crc32c_final(logic [31:0] crc);
    return crc ^ CRC32C_XOROUT;
  endfunction

endpackage
