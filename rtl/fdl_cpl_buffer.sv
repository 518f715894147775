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

  localparam int unsigned NumHeld = 2;

  typedef struct packed {
    logic [TagIdxW-1:0] tag;
    logic               slot;
  } line_t;

  logic [1:0] wr_bank, rd_bank;
  logic [1:0] held_bank[NumHeld];
  logic [1:0] rd_bank_q;
  logic [LINE_W-1:0] bank_rdata[NumBanks];
  logic read_go;
  logic force_oldest;
  logic line_pending;
  logic [NumHeld-1:0] held_write;
  logic new_write;

  logic [NumHeld-1:0] held_valid_q, held_valid_d;
  line_t held_line_q[NumHeld], held_line_d[NumHeld];
  logic [LINE_W-1:0] held_data_q[NumHeld], held_data_d[NumHeld];

  // Line index {tag, slot}, so the bank is {tag[0], slot}
  assign wr_bank = {wr_tag_i[0], wr_slot_i};
  assign rd_bank = {rd_tag_i[0], rd_slot_i};

  for (genvar entry = 0; entry < NumHeld; entry++) begin : gen_held_bank
    assign held_bank[entry] = {held_line_q[entry].tag[0], held_line_q[entry].slot};
  end

  // Bank arbitration
  //
  // A read wins over writes to its bank, and a completion write that loses
  // waits in a two-entry held queue, oldest first. Writes to one bank leave in
  // arrival order, so two writes of one line never swap. When both entries are
  // full the oldest is written whatever the read wants, so there is always room
  // for the next completion line. A read of a line still held waits for its
  // write. A tag is released no earlier than its last write and read at least
  // three cycles later, so that wait is only a guard.
  assign force_oldest = &held_valid_q;

  always_comb begin
    line_pending = 1'b0;
    for (int entry = 0; entry < NumHeld; entry++) begin
      if (held_valid_q[entry] && held_line_q[entry].tag == rd_tag_i &&
          held_line_q[entry].slot == rd_slot_i) begin
        line_pending = 1'b1;
      end
    end
  end

  assign rd_ready_o = !line_pending && !(force_oldest && held_bank[0] == rd_bank);
  assign read_go = rd_valid_i && rd_ready_o;

  assign held_write[0] = held_valid_q[0] &&
      (force_oldest || !(read_go && held_bank[0] == rd_bank));
  assign held_write[1] = held_valid_q[1] && !(held_valid_q[0] && held_bank[0] == held_bank[1]) &&
      !(read_go && held_bank[1] == rd_bank);
  assign new_write = wr_valid_i && !(read_go && wr_bank == rd_bank) &&
      !(held_valid_q[0] && held_bank[0] == wr_bank) && !(held_valid_q[1] && held_bank[1] == wr_bank);

  // Held queue, compacted in arrival order
  always_comb begin
    int unsigned count;
    count = 0;
    held_valid_d = '0;
    held_line_d = held_line_q;
    held_data_d = held_data_q;
    for (int entry = 0; entry < NumHeld; entry++) begin
      if (held_valid_q[entry] && !held_write[entry]) begin
        held_valid_d[count] = 1'b1;
        held_line_d[count] = held_line_q[entry];
        held_data_d[count] = held_data_q[entry];
        count++;
      end
    end
    if (wr_valid_i && !new_write && count < NumHeld) begin
      held_valid_d[count] = 1'b1;
      held_line_d[count] = '{tag: wr_tag_i, slot: wr_slot_i};
      held_data_d[count] = wr_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= '0;
      held_line_q  <= '{default: '0};
    end else begin
      held_valid_q <= held_valid_d;
      held_line_q  <= held_line_d;
    end
  end

  // Wide data is not reset
  always_ff @(posedge clk_i) begin
    held_data_q <= held_data_d;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic [NumHeld-1:0] bank_held;
    logic bank_new, bank_write, bank_read;
    logic [BankAddrW-1:0] bank_addr;
    logic [LINE_W-1:0] bank_wdata;

    for (genvar entry = 0; entry < NumHeld; entry++) begin : gen_entry
      assign bank_held[entry] = held_write[entry] && held_bank[entry] == 2'(bank);
    end

    assign bank_new   = new_write && wr_bank == 2'(bank);
    assign bank_write = |bank_held || bank_new;
    assign bank_read  = read_go && rd_bank == 2'(bank);

    always_comb begin
      if (bank_held[0]) begin
        bank_addr  = BankAddrW'(held_line_q[0].tag >> 1);
        bank_wdata = held_data_q[0];
      end else if (bank_held[1]) begin
        bank_addr  = BankAddrW'(held_line_q[1].tag >> 1);
        bank_wdata = held_data_q[1];
      end else if (bank_new) begin
        bank_addr  = BankAddrW'(wr_tag_i >> 1);
        bank_wdata = wr_data_i;
      end else begin
        bank_addr  = BankAddrW'(rd_tag_i >> 1);
        bank_wdata = wr_data_i;
      end
    end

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

    `FDL_ASSERT(OneAccess, $onehot0({bank_held, bank_new, bank_read}))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= '0;
    end else if (read_go) begin
      rd_bank_q <= rd_bank;
    end
  end

  assign rd_data_o = bank_rdata[rd_bank_q];

  `FDL_ASSERT(NoHeldLost, !(wr_valid_i && !new_write && (held_valid_q & ~held_write) == '1))
  `FDL_ASSERT(NoStaleRead, read_go |-> !line_pending)
  `FDL_COVER(WriteHeld, wr_valid_i && !new_write)
  `FDL_COVER(BothHeld, force_oldest)
  `FDL_COVER(ReadStalled, rd_valid_i && !rd_ready_o)

endmodule
