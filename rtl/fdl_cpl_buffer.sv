// Completion buffer: two lines a tag in four one-port banks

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

  localparam int unsigned NumHeld = 4;

  typedef struct packed {
    logic [TagIdxW-1:0] tag;
    logic               slot;
  } line_t;

  if (NUM_TAGS < 2 * NumBanks) begin : gen_tags_check
    $error("fdl_cpl_buffer: at least eight tags are needed");
  end

  // Line (tag, slot) sits in bank tag[1:0] + slot, at word {tag >> 2, slot}. A run of
  // one-line reads with consecutive tags then walks through all four banks, and the two
  // lines of a tag are never in one bank.
  function automatic logic [1:0] bank_of(logic [1:0] tag_low, logic slot);
    return tag_low + 2'(slot);
  endfunction

  function automatic logic [BankAddrW-1:0] word_of(logic [TagIdxW-3:0] tag_high, logic slot);
    return {tag_high, slot};
  endfunction

  logic [1:0] wr_bank, rd_bank;
  logic [1:0] held_bank[NumHeld];
  logic [1:0] rd_bank_q;
  logic [LINE_W-1:0] bank_rdata[NumBanks];
  logic read_go;
  logic force_oldest;
  logic line_pending;
  logic [LINE_W-1:0] held_rdata;
  logic rd_held_q;
  logic [LINE_W-1:0] rd_held_data_q;
  logic [NumHeld-1:0] held_write;
  logic [NumHeld-1:0] held_behind;
  logic new_behind;
  logic new_write;

  logic [NumHeld-1:0] held_valid_q, held_valid_d;
  line_t held_line_q[NumHeld], held_line_d[NumHeld];
  logic [LINE_W-1:0] held_data_q[NumHeld], held_data_d[NumHeld];

  assign wr_bank = bank_of(wr_tag_i[1:0], wr_slot_i);
  assign rd_bank = bank_of(rd_tag_i[1:0], rd_slot_i);

  for (genvar entry = 0; entry < NumHeld; entry++) begin : gen_held_bank
    assign held_bank[entry] = bank_of(held_line_q[entry].tag[1:0], held_line_q[entry].slot);
  end

  // Bank arbitration
  //
  // A read wins its bank, and a completion write that loses waits in the held
  // queue. Every bank takes the oldest held write that is not blocked by the
  // read, so writes of one line never swap and held writes to different banks
  // leave in the same cycle. Only when all four entries are full is the oldest
  // written over the read, to keep room for the next completion line.
  //
  // A tag can be picked two cycles after its last completion line, while that
  // line still waits for a busy bank. Such a read takes the line from the held
  // entry instead of waiting, and leaves its bank to the writes.
  assign force_oldest = &held_valid_q;

  always_comb begin
    line_pending = 1'b0;
    held_rdata   = held_data_q[0];
    for (int entry = 0; entry < NumHeld; entry++) begin
      if (held_valid_q[entry] && held_line_q[entry].tag == rd_tag_i &&
          held_line_q[entry].slot == rd_slot_i) begin
        line_pending = 1'b1;
        held_rdata   = held_data_q[entry];
      end
    end
  end

  assign rd_ready_o = line_pending || !(force_oldest && held_bank[0] == rd_bank);
  assign read_go = rd_valid_i && rd_ready_o && !line_pending;

  // An entry is behind when an older valid entry waits for the same bank
  always_comb begin
    held_behind = '0;
    new_behind  = 1'b0;
    for (int entry = 0; entry < NumHeld; entry++) begin
      for (int older = 0; older < entry; older++) begin
        if (held_valid_q[older] && held_bank[older] == held_bank[entry]) begin
          held_behind[entry] = 1'b1;
        end
      end
      if (held_valid_q[entry] && held_bank[entry] == wr_bank) begin
        new_behind = 1'b1;
      end
    end
  end

  always_comb begin
    held_write[0] = held_valid_q[0] && (force_oldest || !(read_go && held_bank[0] == rd_bank));
    for (int entry = 1; entry < NumHeld; entry++) begin
      held_write[entry] = held_valid_q[entry] && !held_behind[entry] &&
          !(read_go && held_bank[entry] == rd_bank);
    end
  end

  assign new_write = wr_valid_i && !new_behind && !(read_go && wr_bank == rd_bank);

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

    // At most one source is active, so the select is a plain priority
    always_comb begin
      bank_addr  = word_of(rd_tag_i[TagIdxW-1:2], rd_slot_i);
      bank_wdata = wr_data_i;
      if (bank_new) begin
        bank_addr = word_of(wr_tag_i[TagIdxW-1:2], wr_slot_i);
      end
      for (int entry = NumHeld - 1; entry >= 0; entry--) begin
        if (bank_held[entry]) begin
          bank_addr  = word_of(held_line_q[entry].tag[TagIdxW-1:2], held_line_q[entry].slot);
          bank_wdata = held_data_q[entry];
        end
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
      rd_held_q <= 1'b0;
    end else if (rd_valid_i && rd_ready_o) begin
      rd_bank_q <= rd_bank;
      rd_held_q <= line_pending;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i && line_pending) begin
      rd_held_data_q <= held_rdata;
    end
  end

  assign rd_data_o = rd_held_q ? rd_held_data_q : bank_rdata[rd_bank_q];

  `FDL_ASSERT(NoHeldLost, !(wr_valid_i && !new_write && (held_valid_q & ~held_write) == '1))
  `FDL_COVER(WriteHeld, wr_valid_i && !new_write)
  `FDL_COVER(HeldFull, force_oldest)
  `FDL_COVER(ReadStalled, rd_valid_i && !rd_ready_o)
  `FDL_COVER(ReadFromHeld, rd_valid_i && line_pending)

endmodule
