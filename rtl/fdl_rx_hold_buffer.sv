// Receive hold buffer in front of the unpacker
//
// Good payload flits are written by sequence number into two one-port banks
// split by sequence parity, and leave strictly in sequence order up to the
// checker's release limit. A read stays off the bank that the checker may
// write in the same cycle, and a two-entry output queue absorbs the stalls of
// the unpacker, with reads issued only when the queue has room for them.

`include "fdl_assert.svh"

module fdl_rx_hold_buffer
  import fdl_pkg::*;
#(
    parameter int unsigned HOLD_FLITS = fdl_pkg::HOLD_DEPTH
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  logic                                write_i,
    input  logic       [$clog2(HOLD_FLITS)-1:0] write_index_i,
    input  flit_body_t                          write_flit_i,
    input  logic                                write_pending_i,
    input  logic                                write_pending_bank_i,
    input  logic       [             SEQ_W-1:0] release_limit_i,
    output logic       [             SEQ_W-1:0] release_seq_o,
    output logic                                flit_valid_o,
    output flit_body_t                          flit_o,
    input  logic                                flit_ready_i
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = HOLD_FLITS / NumBanks;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned FlitBodyW = $bits(flit_body_t);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic [SEQ_W-1:0] release_d, release_q;
  logic read_inflight_d, read_inflight_q;
  logic read_bank_d, read_bank_q;
  logic read, flits_waiting, out_room, read_blocked, out_pop;
  logic [OutCountW-1:0] out_count;
  logic out_ready;
  logic [NumBanks-1:0][FlitBodyW-1:0] bank_rdata;

  if (HOLD_FLITS < 4 || (HOLD_FLITS & (HOLD_FLITS - 1)) != 0) begin : gen_depth_check
    $error("fdl_rx_hold_buffer: HOLD_FLITS must be a power of two of at least 4");
  end

  // Read issue
  assign out_pop = flit_valid_o && flit_ready_i;
  assign flits_waiting = (release_q != release_limit_i);
  assign out_room = (int'(out_count) + int'(read_inflight_q) - int'(out_pop)) < int'(OutDepth);
  assign read_blocked = write_pending_i && (write_pending_bank_i == release_q[0]);
  assign read = flits_waiting && out_room && !read_blocked && !flush_i;

  always_comb begin
    release_d = release_q;
    if (read) begin
      release_d = release_q + 1'b1;
    end
    if (flush_i) begin
      release_d = '0;
    end
  end

  assign read_inflight_d = read;
  assign read_bank_d = release_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q       <= '0;
      read_inflight_q <= 1'b0;
      read_bank_q     <= 1'b0;
    end else begin
      release_q       <= release_d;
      read_inflight_q <= read_inflight_d;
      read_bank_q     <= read_bank_d;
    end
  end

  assign release_seq_o = release_q;

  // Banks by sequence parity
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic bank_write, bank_read;
    logic [BankAddrW-1:0] bank_addr;

    assign bank_write = write_i && (write_index_i[0] == bank[0]);
    assign bank_read  = read && (release_q[0] == bank[0]);
    assign bank_addr  = bank_write ? write_index_i[BankAddrW:1] : release_q[BankAddrW:1];

    fdl_ram_1p #(
        .WIDTH(FlitBodyW),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (bank_write || bank_read),
        .we_i   (bank_write),
        .addr_i (bank_addr),
        .wdata_i(write_flit_i),
        .rdata_o(bank_rdata[bank])
    );

    `FDL_ASSERT(OneAccessPerBank, !(bank_write && bank_read))
  end

  // Output queue
  fdl_fifo #(
      .WIDTH(FlitBodyW),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (read_inflight_q && !flush_i),
      .in_ready_o (out_ready),
      .in_data_i  (bank_rdata[read_bank_q]),
      .out_valid_o(flit_valid_o),
      .out_ready_i(flit_ready_i),
      .out_data_o (flit_o),
      .count_o    (out_count)
  );

  `FDL_ASSERT(WriteAnnounced,
              write_i |-> write_pending_i && (write_pending_bank_i == write_index_i[0]))
  `FDL_ASSERT(ReadWithinLimit, read |-> release_q != release_limit_i)
  `FDL_ASSERT(OutQueueNeverOverflows, read_inflight_q |-> out_ready)
  `FDL_ASSERT_KNOWN(ReleaseKnown, release_q)
  `FDL_ASSERT_KNOWN(FlitValidKnown, flit_valid_o)
  `FDL_COVER(ReadBlockedByWrite, flits_waiting && out_room && read_blocked)
  `FDL_COVER(WriteAndReadTogether, write_i && read)

endmodule
