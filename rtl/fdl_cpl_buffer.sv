// Completion buffer: two lines a tag in four one-port banks by line index

`include "fdl_assert.svh"

module fdl_cpl_buffer #(
    parameter int unsigned NUM_TAGS = fdl_pkg::NUM_TAGS,
    parameter int unsigned TagIdxW  = $clog2(NUM_TAGS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Completion side, never stalled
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

  logic [1:0] wr_bank, rd_bank, held_bank;
  logic [1:0] rd_bank_q;
  logic [LINE_W-1:0] bank_rdata[NumBanks];
  logic read_go;
  logic write_hold;
  logic write_now;

  logic held_valid_q;
  logic [TagIdxW-1:0] held_tag_q;
  logic held_slot_q;
  logic [LINE_W-1:0] held_data_q;

  // Line index {tag, slot}, so the bank is {tag[0], slot}
  assign wr_bank = {wr_tag_i[0], wr_slot_i};
  assign rd_bank = {rd_tag_i[0], rd_slot_i};
  assign held_bank = {held_tag_q[0], held_slot_q};

  // Bank arbitration
  //
  // A read wins over a new write to its bank, and the write waits one cycle in
  // the held register. A held write always goes in the next cycle, so only a
  // second conflict in a row costs a read. The reader's beats of one tag
  // alternate between slots and never meet the same bank twice in a row. A tag
  // is released no earlier than its last write and read at least three cycles
  // later, so the one-cycle delay never exposes old data.
  assign rd_ready_o = !(held_valid_q && held_bank == rd_bank);
  assign read_go = rd_valid_i && rd_ready_o;
  assign write_hold = wr_valid_i && ((read_go && wr_bank == rd_bank) ||
      (held_valid_q && held_bank == wr_bank));
  assign write_now = wr_valid_i && !write_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_tag_q   <= '0;
      held_slot_q  <= 1'b0;
    end else begin
      held_valid_q <= write_hold;
      if (write_hold) begin
        held_tag_q  <= wr_tag_i;
        held_slot_q <= wr_slot_i;
      end
    end
  end

  // Wide data is not reset
  always_ff @(posedge clk_i) begin
    if (write_hold) begin
      held_data_q <= wr_data_i;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic bank_held, bank_write, bank_read;
    logic [BankAddrW-1:0] bank_addr;
    logic [LINE_W-1:0] bank_wdata;

    assign bank_held = held_valid_q && held_bank == 2'(bank);
    assign bank_write = bank_held || (write_now && wr_bank == 2'(bank));
    assign bank_read = read_go && rd_bank == 2'(bank);

    always_comb begin
      if (bank_held) begin
        bank_addr = BankAddrW'(held_tag_q >> 1);
      end else if (bank_write) begin
        bank_addr = BankAddrW'(wr_tag_i >> 1);
      end else begin
        bank_addr = BankAddrW'(rd_tag_i >> 1);
      end
    end

    assign bank_wdata = bank_held ? held_data_q : wr_data_i;

    fdl_ram_1p #(
        .WIDTH(LINE_W),
        .DEPTH(BankDepth)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_write || bank_read),
        .we_i   (bank_write),
        .addr_i (bank_addr),
        .wdata_i(bank_wdata),
        .rdata_o(bank_rdata[bank])
    );

    `FDL_ASSERT(OneAccess, !(bank_write && bank_read))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else if (read_go) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data_o = bank_rdata[rd_bank_q];

  `FDL_ASSERT(HeldNotReread, read_go && held_valid_q |-> held_bank != rd_bank)
  `FDL_ASSERT(OneWriteABank, !(held_valid_q && write_now && held_bank == wr_bank))
  `FDL_COVER(WriteHeld, write_hold)
  `FDL_COVER(ReadStalled, rd_valid_i && !rd_ready_o)

endmodule
