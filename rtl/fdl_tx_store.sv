// Banked storage of headers or payload lines on one-port memories
//
// Each writer writes into a bank that the allocator set aside for it a cycle ahead, so a
// write request drives only the enables of one bank. The caller names in read_next_i every
// bank it may read in the next cycle, and those banks are never set aside. Read data stays
// on a port until its next read.

`include "fdl_assert.svh"

module fdl_tx_store #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned ENTRIES = 512,
    parameter int unsigned BANKS = 4,
    parameter int unsigned WRITERS = 3,
    parameter int unsigned READS = 1,
    parameter int unsigned FREES = 1,
    parameter bit CHAINED = 1'b0,
    localparam int unsigned PtrW = $clog2(ENTRIES),
    localparam int unsigned CountW = $clog2(ENTRIES + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [ BANKS-1:0] read_next_i,
    // Writes
    input  logic              wr_valid_i  [WRITERS],
    input  logic [ BANKS-1:0] wr_avoid_i  [WRITERS],
    input  logic [ WIDTH-1:0] wr_data_i   [WRITERS],
    output logic              wr_ready_o  [WRITERS],
    output logic              wr_grant_o  [WRITERS],
    output logic [  PtrW-1:0] wr_ptr_o    [WRITERS],
    // Reads, data one cycle later and held
    input  logic              rd_valid_i  [  READS],
    input  logic [  PtrW-1:0] rd_ptr_i    [  READS],
    output logic [ WIDTH-1:0] rd_data_o   [  READS],
    // Entries given back
    input  logic              free_valid_i[  FREES],
    input  logic [  PtrW-1:0] free_ptr_i  [  FREES],
    output logic [CountW-1:0] free_count_o
);

  localparam int unsigned BankW = $clog2(BANKS);
  localparam int unsigned Depth = ENTRIES / BANKS;
  localparam int unsigned IndexW = $clog2(Depth);

  logic [BANKS-1:0] read_banks;
  logic [BankW-1:0] grant_bank[WRITERS];
  logic [BANKS-1:0] aside[WRITERS];
  logic [IndexW-1:0] grant_index[WRITERS];
  logic [BankW-1:0] free_bank[FREES];
  logic [IndexW-1:0] free_index[FREES];
  logic [BankW-1:0] read_bank_q[READS];
  logic [WIDTH-1:0] bank_rdata[BANKS];
  logic [IndexW-1:0] first_free[BANKS];

  always_comb begin
    read_banks = '0;
    for (int unsigned port = 0; port < READS; port++) begin
      if (rd_valid_i[port]) begin
        read_banks[rd_ptr_i[port][PtrW-1-:BankW]] = 1'b1;
      end
    end
  end

  for (genvar port = 0; port < FREES; port++) begin : gen_free
    assign free_bank[port]  = free_ptr_i[port][PtrW-1-:BankW];
    assign free_index[port] = free_ptr_i[port][IndexW-1:0];
  end

  fdl_tx_bank_alloc #(
      .BANKS  (BANKS),
      .DEPTH  (Depth),
      .WRITERS(WRITERS),
      .FREES  (FREES),
      .CHAINED(CHAINED)
  ) u_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_next_i (read_next_i),
      .avoid_i     (wr_avoid_i),
      .want_i      (wr_valid_i),
      .ready_o     (wr_ready_o),
      .grant_o     (wr_grant_o),
      .aside_o     (aside),
      .bank_o      (grant_bank),
      .index_o     (grant_index),
      .first_free_o(first_free),
      .free_valid_i(free_valid_i),
      .free_bank_i (free_bank),
      .free_index_i(free_index),
      .free_count_o(free_count_o)
  );

  for (genvar writer = 0; writer < WRITERS; writer++) begin : gen_wr_ptr
    assign wr_ptr_o[writer] = {grant_bank[writer], grant_index[writer]};
  end

  // One macro per bank. A bank set aside for a writer is never read in that cycle, and a
  // write always goes to the bank's registered candidate entry, so address and data are
  // chosen from registers and the write requests only drive the enables.
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic read, write, reserved;
    logic request;
    logic [IndexW-1:0] read_address, address;
    logic [WIDTH-1:0] wdata;

    always_comb begin
      read = 1'b0;
      write = 1'b0;
      reserved = 1'b0;
      read_address = '0;
      wdata = '0;
      for (int unsigned port = 0; port < READS; port++) begin
        if (rd_valid_i[port] && rd_ptr_i[port][PtrW-1-:BankW] == BankW'(bank)) begin
          read = 1'b1;
          read_address = rd_ptr_i[port][IndexW-1:0];
        end
      end
      for (int unsigned writer = 0; writer < WRITERS; writer++) begin
        if (aside[writer][bank]) begin
          reserved = 1'b1;
          wdata = wr_data_i[writer];
          write = wr_grant_o[writer];
        end
      end
    end

    assign request = read || write;
    assign address = reserved ? first_free[bank] : read_address;

    `FDL_ASSERT(ReadNotReserved, !(read && reserved))

    fdl_ram_1p #(
        .WIDTH(WIDTH),
        .DEPTH(Depth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (request),
        .we_i   (write),
        .addr_i (address),
        .wdata_i(wdata),
        .rdata_o(bank_rdata[bank])
    );

    `FDL_ASSERT(OneAccess, !(write && read_banks[bank]))
  end

  // Reads were announced a cycle ahead
`ifndef SYNTHESIS
  logic [BANKS-1:0] read_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_next_q <= '0;
    end else begin
      read_next_q <= read_next_i;
    end
  end
`endif

  `FDL_ASSERT(ReadsAnnounced, (read_banks & ~read_next_q) == '0)

  // Read data follows the bank of the last read on each port
  for (genvar port = 0; port < READS; port++) begin : gen_read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q[port] <= '0;
      end else if (rd_valid_i[port]) begin
        read_bank_q[port] <= rd_ptr_i[port][PtrW-1-:BankW];
      end
    end
    assign rd_data_o[port] = bank_rdata[read_bank_q[port]];
  end

  // Reads of one cycle use different banks
  for (genvar first = 0; first < READS; first++) begin : gen_read_check
    for (genvar second = first + 1; second < READS; second++) begin : gen_pair
      `FDL_ASSERT(ReadsApart,
                  !(rd_valid_i[first] && rd_valid_i[second] &&
                  rd_ptr_i[first][PtrW-1-:BankW] == rd_ptr_i[second][PtrW-1-:BankW]))
    end
  end

endmodule
