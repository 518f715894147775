// Flit CRC-64 as a two-stage XOR network
//
// The CRC is linear in the data, so every result bit is the parity of a fixed
// subset of the 1,936 covered bits plus a constant from the all-ones start
// value. We derive those subsets from the polynomial at elaboration, take
// partial parities over eight blocks in the first stage and combine them in
// the second.

`include "fdl_assert.svh"

module fdl_crc64
  import fdl_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic [CRC_COVER_W-1:0] data_i,
    output logic                   valid_o,
    output logic [      CRC_W-1:0] crc_o
);

  localparam int unsigned NumBlocks = 8;
  localparam int unsigned BlockW = CRC_COVER_W / NumBlocks;

  // One serial step with no data bit, as the register shifts
  function automatic logic [CRC_W-1:0] lfsr_step(logic [CRC_W-1:0] state);
    return {state[CRC_W-2:0], 1'b0} ^ (state[CRC_W-1] ? CRC_POLY : '0);
  endfunction

  // Data bits whose parity forms result bit row. Data bit 8b+k is sent at
  // serial position 8b+7-k, and a bit sent at position p adds the polynomial
  // shifted by the steps that follow it.
  function automatic logic [CRC_COVER_W-1:0] crc_row(logic [$clog2(CRC_W)-1:0] row);
    logic [CRC_COVER_W-1:0] mask;
    logic [CRC_W-1:0] column;
    mask   = '0;
    column = CRC_POLY;
    for (int position = CRC_COVER_W - 1; position >= 0; position--) begin
      mask[8*(position/8)+7-(position%8)] = column[row];
      column = lfsr_step(column);
    end
    return mask;
  endfunction

  // Start value carried through every step, then the final inversion
  function automatic logic [CRC_W-1:0] crc_constant();
    logic [CRC_W-1:0] state;
    state = CRC_INIT;
    for (int position = 0; position < CRC_COVER_W; position++) begin
      state = lfsr_step(state);
    end
    return state ^ CRC_XOROUT;
  endfunction

  localparam logic [CRC_W-1:0] CrcConstant = crc_constant();

  logic valid_q1, valid_q2;
  logic [NumBlocks-1:0][CRC_W-1:0] partial_d, partial_q;
  logic [CRC_W-1:0] crc_d, crc_q;

  if (NumBlocks * BlockW != CRC_COVER_W) begin : gen_block_check
    $error("fdl_crc64: blocks must cover the data exactly");
  end

  // Stage one, block parities
  for (genvar row = 0; row < CRC_W; row++) begin : gen_row
    localparam logic [CRC_COVER_W-1:0] RowMask = crc_row($clog2(CRC_W)'(row));
    for (genvar block = 0; block < NumBlocks; block++) begin : gen_block
      assign partial_d[block][row] = ^(data_i[block*BlockW+:BlockW] &
                                       RowMask[block*BlockW+:BlockW]);
    end
  end

  // Stage two, combine
  always_comb begin
    crc_d = CrcConstant;
    for (int block = 0; block < NumBlocks; block++) begin
      crc_d ^= partial_q[block];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
    end else begin
      valid_q1 <= valid_i;
      valid_q2 <= valid_q1;
    end
  end

  // Datapath flops load only with valid and need no reset
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      partial_q <= partial_d;
    end
    if (valid_q1) begin
      crc_q <= crc_d;
    end
  end

  assign valid_o = valid_q2;
  assign crc_o   = crc_q;

  `FDL_ASSERT_KNOWN(a_valid_known, valid_i)
  `FDL_ASSERT(a_result_known, valid_o |-> !$isunknown(crc_o))

endmodule
