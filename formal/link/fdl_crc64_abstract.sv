// Stand-in for fdl_crc64 in the link proof: the same two-stage latency and a CRC of zero
//
// The channel marks a corrupted flit through its uncorrectable flags instead of changing
// its bits, so the checker rejects it whatever the CRC. The real CRC network is over
// 120,000 gates, which the solvers do not carry through the proof depth.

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

  logic valid_q1, valid_q2;
  logic unused_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
    end else begin
      valid_q1 <= valid_i;
      valid_q2 <= valid_q1;
    end
  end

  assign valid_o = valid_q2;
  assign crc_o = '0;
  assign unused_data = ^data_i;

endmodule
