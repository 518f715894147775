// Bit-serial flit CRC, the reference of every testbench that builds flits

// One bit at a time, most significant bit of each byte first
function automatic logic [fdl_pkg::CRC_W-1:0] serial_crc(input byte unsigned bytes[],
                                                         input int length);
  logic [fdl_pkg::CRC_W-1:0] state;
  logic feedback;
  state = fdl_pkg::CRC_INIT;
  for (int b = 0; b < length; b++) begin
    for (int k = 7; k >= 0; k--) begin
      feedback = state[fdl_pkg::CRC_W-1] ^ bytes[b][k];
      state = state << 1;
      if (feedback) state ^= fdl_pkg::CRC_POLY;
    end
  end
  return state ^ fdl_pkg::CRC_XOROUT;
endfunction

function automatic logic [fdl_pkg::CRC_W-1:0] flit_crc(
    input logic [fdl_pkg::CRC_COVER_W-1:0] data);
  byte unsigned bytes[];
  bytes = new[fdl_pkg::CRC_COVER_BYTES];
  for (int b = 0; b < fdl_pkg::CRC_COVER_BYTES; b++) bytes[b] = data[8*b+:8];
  return serial_crc(bytes, fdl_pkg::CRC_COVER_BYTES);
endfunction
