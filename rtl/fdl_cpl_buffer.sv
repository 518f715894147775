// Completion buffer: two lines a tag in four one-port banks by line index

`include "fdl_assert.svh"

module fdl_cpl_buffer #(
    parameter int unsigned NUM_TAGS = fdl_pkg::NUM_TAGS,
    parameter int unsigned TagIdxW  = $clog2(NUM_TAGS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Completion side. A claimed bank is closed to reads even if no write follows.
    input logic                       wr_claim_i,
    input logic                       wr_valid_i,
    input logic [        TagIdxW-1:0] wr_tag_i,
    input logic                       wr_slot_i,
    input logic [fdl_pkg::LINE_W-1:0] wr_data_i,

    // Read side, data one cycle after rd_valid_i && rd_ready_o
    input  logic                       rd_valid_i,
    output logic                       rd_ready_o,
    input  logic [        TagIdxW-1:0] rd_tag_i,
    input  logic                       rd_slot_i,
    output logic [fdl_pkg::LINE_W-1:0] rd_data_o
);

  import fdl_pkg::*;

  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankDepth = NUM_TAGS / 2;
  localparam int unsigned BankAddrW = $clog2(BankDepth);

  logic [1:0] wr_bank, rd_bank;
  logic [1:0] rd_bank_q;
  logic [LINE_W-1:0] bank_rdata[NumBanks];

  // Line index {tag, slot}, so the bank is {tag[0], slot}
  assign wr_bank = {wr_tag_i[0], wr_slot_i};
  assign rd_bank = {rd_tag_i[0], rd_slot_i};
  assign rd_ready_o = !(wr_claim_i && wr_bank == rd_bank);

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic bank_write, bank_read;

    assign bank_write = wr_valid_i && wr_bank == 2'(bank);
    assign bank_read  = rd_valid_i && rd_ready_o && rd_bank == 2'(bank);

    fdl_ram_1p #(
        .WIDTH(LINE_W),
        .DEPTH(BankDepth)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_write || bank_read),
        .we_i   (bank_write),
        .addr_i (BankAddrW'(bank_write ? wr_tag_i >> 1 : rd_tag_i >> 1)),
        .wdata_i(wr_data_i),
        .rdata_o(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else if (rd_valid_i && rd_ready_o) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data_o = bank_rdata[rd_bank_q];

  `FDL_ASSERT(WriteIsClaimed, wr_valid_i |-> wr_claim_i)
  `FDL_ASSERT(NoBankConflict, !(wr_valid_i && rd_valid_i && rd_ready_o && wr_bank == rd_bank))

endmodule
