// Testbench utilities: random numbers, CRC, flit layout

// Simulation-wide state
longint unsigned cycle = 0;
int unsigned error_count = 0;
int unsigned check_count = 0;

localparam int DEV = 0;
localparam int HOST = 1;

function automatic string side_name(int side);
  return (side == DEV) ? "dev" : "host";
endfunction

function automatic void tb_error(string msg);
  error_count++;
  $error("cycle %0d: %s", cycle, msg);
endfunction

function automatic void tb_check(bit ok, string msg);
  check_count++;
  if (!ok) tb_error(msg);
endfunction

// xorshift64* so that both simulators draw the same numbers
class fdl_tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
    if (state == 0) state = 1;
  endfunction

  function longint unsigned next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned next32();
    longint unsigned value;
    value = next64();
    return value[63:32];
  endfunction

  // Uniform in [low, high]
  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(next32() % (high - low + 1));
  endfunction

  // True with probability percent/100
  function bit chance(int percent);
    return int'(next32() % 100) < percent;
  endfunction
endclass

// Contents of memory never written, known to the memory models and the reference
function automatic byte unsigned init_byte(longint unsigned addr);
  longint unsigned mix;
  mix = addr * 64'h9E37_79B9_7F4A_7C15;
  mix ^= mix >> 29;
  return mix[47:40];
endfunction

// CRC-64 (ECMA-182), MSB first, table per byte
longint unsigned crc_table[256];
bit crc_table_ready = 0;

function automatic void crc_build_table();
  longint unsigned value;
  for (int index = 0; index < 256; index++) begin
    value = longint'(index) << 56;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (value[63]) value = (value << 1) ^ CRC_POLY;
      else value = value << 1;
    end
    crc_table[index] = value;
  end
  crc_table_ready = 1;
endfunction

function automatic logic [CRC_W-1:0] flit_crc(logic [FLIT_W-1:0] logical);
  longint unsigned crc;
  byte unsigned data;
  if (!crc_table_ready) crc_build_table();
  crc = CRC_INIT;
  for (int b = 0; b < CRC_COVER_BYTES; b++) begin
    data = logical[8*b+:8];
    crc  = (crc << 8) ^ crc_table[crc[63:56]^data];
  end
  return crc ^ CRC_XOROUT;
endfunction

// CRC bytes as stored in the flit, most significant byte first
function automatic logic [CRC_W-1:0] flit_crc_field(logic [FLIT_W-1:0] logical);
  logic [CRC_W-1:0] stored;
  for (int b = 0; b < CRC_BYTES; b++) begin
    stored[63-8*b-:8] = logical[8*(CRC_OFFSET+b)+:8];
  end
  return stored;
endfunction

function automatic bit flit_crc_ok(logic [FLIT_W-1:0] logical);
  return flit_crc(logical) == flit_crc_field(logical);
endfunction

// FEC group layout on the PHY bus
localparam int GROUP_BASE[3] = '{0, 86, 171};
localparam int GROUP_DATA[3] = '{84, 83, 83};

function automatic int wire_byte(int logical_byte);
  return GROUP_BASE[logical_byte%3] + logical_byte / 3;
endfunction

function automatic logic [FLIT_W-1:0] deinterleave(logic [FLIT_W-1:0] wire_flit);
  logic [FLIT_W-1:0] logical;
  logical = '0;
  for (int b = 0; b < FEC_DATA_BYTES; b++) logical[8*b+:8] = wire_flit[8*wire_byte(b)+:8];
  return logical;
endfunction

function automatic logic [FLIT_W-1:0] interleave(logic [FLIT_W-1:0] logical);
  logic [FLIT_W-1:0] wire_flit;
  wire_flit = '0;
  for (int b = 0; b < FEC_DATA_BYTES; b++) wire_flit[8*wire_byte(b)+:8] = logical[8*b+:8];
  return wire_flit;
endfunction

// Parity of our own choice: XOR and sum of the group's data bytes
function automatic logic [FLIT_W-1:0] fill_parity(logic [FLIT_W-1:0] wire_flit);
  logic [FLIT_W-1:0] filled;
  byte unsigned parity_xor;
  byte unsigned parity_sum;
  filled = wire_flit;
  for (int g = 0; g < FEC_GROUPS; g++) begin
    parity_xor = 0;
    parity_sum = 0;
    for (int p = 0; p < GROUP_DATA[g]; p++) begin
      parity_xor ^= wire_flit[8*(GROUP_BASE[g]+p)+:8];
      parity_sum += wire_flit[8*(GROUP_BASE[g]+p)+:8];
    end
    filled[8*(GROUP_BASE[g]+GROUP_DATA[g])+:8]   = parity_xor;
    filled[8*(GROUP_BASE[g]+GROUP_DATA[g]+1)+:8] = parity_sum;
  end
  return filled;
endfunction

function automatic bit parity_bytes_zero(logic [FLIT_W-1:0] wire_flit);
  for (int g = 0; g < FEC_GROUPS; g++) begin
    if (wire_flit[8*(GROUP_BASE[g]+GROUP_DATA[g])+:16] != '0) return 0;
  end
  return 1;
endfunction

function automatic flit_hdr_t flit_header(logic [FLIT_W-1:0] logical);
  return flit_hdr_t'(logical[FLIT_HDR_W-1:0]);
endfunction

function automatic logic [31:0] flit_dw(logic [FLIT_W-1:0] logical, int index);
  return logical[8*TLP_SPACE_OFFSET+32*index+:32];
endfunction

// Lines touched by the byte range [first, last]
function automatic int lines_touched(longint unsigned first, longint unsigned last);
  return int'((last >> 7) - (first >> 7)) + 1;
endfunction
