// Pick of DMA write table entries for the parking reader
//
// A write is ready once its beats are parked, its translation is back and, unless
// relaxed, the entry it points to has settled. The ready vector is registered in
// front of an arbiter whose grant starts the table's request and translation RAM
// reads, and the picked write waits in a three-word FIFO for the reader. A write is not
// ready while the lines of its VC picked here and held in the transmit queues, or those of
// both VCs together, have reached their open limits, so the reader never takes a write
// that the queues have no room for. A write that will fail sends no lines, so it
// is picked whether its VC is open or not.

`include "fdl_assert.svh"

module fdl_dma_write_pick #(
    parameter int unsigned QUEUED_W = fdl_dma_pkg::DMA_QUEUED_W,
    localparam int unsigned Entries = fdl_dma_pkg::DMA_WRITE_ENTRIES,
    localparam int unsigned EntryW  = fdl_dma_pkg::DMA_ENTRY_W
) (
    input logic clk_i,
    input logic rst_ni,

    // DMA write lines per VC held in the transmit queues
    input logic [QUEUED_W-1:0] queued_lines_i[2],

    // Entry state
    input logic [        Entries-1:0] valid_i,
    input logic [        Entries-1:0] picked_i,
    input logic [        Entries-1:0] filled_i,
    input logic [        Entries-1:0] xlat_needed_i,
    input logic [        Entries-1:0] xlat_done_i,
    input logic [        Entries-1:0] xlat_ok_i,
    input logic [        Entries-1:0] ro_i,
    input logic [        Entries-1:0] order_clear_i,
    input logic [         EntryW-1:0] order_pred_i [Entries],
    input logic [fdl_pkg::FUNC_W-1:0] func_i       [Entries],
    input logic [        Entries-1:0] vc_i,
    input logic [        Entries-1:0] in_reset_i,
    input logic [        Entries-1:0] link_lost_i,
    input logic [        Entries-1:0] bad_i,

    // Grant, which starts the RAM reads, and the words read a cycle later
    output logic                                    read_o,
    output logic [                      EntryW-1:0] entry_o,
    input  logic [fdl_dma_pkg::DMA_LINE_ADDR_W-1:0] line_i,
    input  logic [                             4:0] len_i,
    input  logic [             fdl_pkg::PAGE_W-1:0] page_i,
    input  logic [            fdl_pkg::EPOCH_W-1:0] epoch_i,
    input  logic [    fdl_dma_pkg::DMA_BLOCK_W-1:0] first_block_i,

    output logic                         pick_valid_o,
    output fdl_dma_pkg::dma_write_pick_t pick_o,
    input  logic                         pick_ready_i
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  // Three words let a RAM read start every cycle while one word waits
  localparam int unsigned OutDepth = 3;

  // The transmit queues hold DMA write lines up to 248 for one VC and 352 for both. A
  // grant misses only the grant of the cycle before, and up to 52 lines sit between this
  // FIFO and the registered copy of the queues' count, so 131 + 2 * 32 + 52 and
  // 235 + 2 * 32 + 52 stay within those. The open bits are registered, so a write counts
  // as a full 32 lines of both VCs in the cycle of its grant and of its own VC in the
  // cycle after, until its length is read.
  localparam int unsigned VcOpenLines = 132;
  localparam int unsigned OpenLines = 236;
  localparam int unsigned FullWriteLines = 32;
  localparam int unsigned PickedW = 8;
  localparam int unsigned HeldGrants = 16;
  localparam int unsigned HeldGrantsW = $clog2(HeldGrants);

  logic [Entries-1:0] failing;
  logic [Entries-1:0] ready_d;
  logic [Entries-1:0] ready_q;
  logic [Entries-1:0] pick_request;
  logic sending_request;
  logic pick_advance;
  logic [HeldGrantsW-1:0] held_grants_q;
  logic [Entries-1:0] pick_gnt;
  logic pick_any;
  logic pick_read;
  logic [EntryW-1:0] pick_entry;
  logic pick_read_q;
  dma_write_pick_t pick_ctx_q;
  dma_write_pick_t pick_word;
  logic [$clog2(OutDepth+1)-1:0] pick_count;
  logic pick_push_ready;
  logic [$bits(dma_write_pick_t)-1:0] pick_out;
  logic [Entries-1:0] pred_strict;
  logic [PickedW-1:0] picked_lines_q[2];
  logic [QUEUED_W-1:0] queued_lines_q[2];
  logic [31:0] seen_lines[2];
  logic [1:0] vc_open_q;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic              vc;
    logic              ro;
    logic              xlat_needed;
    logic              xlat_done;
    logic              xlat_ok;
    logic              in_reset;
    logic              link_lost;
    logic              bad;
  } entry_bits_t;

  localparam int unsigned EntryBitsW = $bits(entry_bits_t);

  entry_bits_t entry_bits[Entries];
  entry_bits_t pick_bits;

  // The ready vector is registered in front of the arbiter, and the entry just
  // picked is cleared from it on the way in. The grant is passed straight to the
  // write that points to it when that one is strict, which keeps a stream of
  // strict writes of one function and VC at one a cycle.
  // Writes that a reset, a link down or an unsupported shape will fail
  assign failing = in_reset_i | link_lost_i | bad_i;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      pred_strict[e] = !ro_i[order_pred_i[e]];
    end
    for (int e = 0; e < Entries; e++) begin
      ready_d[e] = valid_i[e] && !picked_i[e] && filled_i[e] &&
          (vc_open_q[vc_i[e]] || failing[e]) &&
          (!xlat_needed_i[e] || xlat_done_i[e]) &&
          (ro_i[e] || order_clear_i[e] ||
           (pick_read && pred_strict[e] && order_pred_i[e] == pick_entry)) &&
          !(pick_read && pick_gnt[e]);
    end
  end

  assign pick_request = ready_q;

  // Lines picked and not yet taken by the reader, per VC
  for (genvar vc = 0; vc < 2; vc++) begin : gen_vc_room
    logic charge, discharge;

    assign charge = pick_read_q && pick_ctx_q.vc == 1'(vc);
    assign discharge = pick_valid_o && pick_ready_i && pick_o.vc == 1'(vc);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        picked_lines_q[vc] <= '0;
        queued_lines_q[vc] <= '0;
      end else begin
        queued_lines_q[vc] <= queued_lines_i[vc];
        picked_lines_q[vc] <= picked_lines_q[vc] +
            (charge ? PickedW'(len_i) + PickedW'(1) : PickedW'(0)) -
            (discharge ? PickedW'(pick_o.len) + PickedW'(1) : PickedW'(0));
      end
    end

    assign seen_lines[vc] = 32'(picked_lines_q[vc]) + 32'(queued_lines_q[vc]) +
        (charge ? FullWriteLines : 0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        vc_open_q[vc] <= 1'b0;
      end else begin
        vc_open_q[vc] <= seen_lines[vc] + (pick_read ? FullWriteLines : 0) < VcOpenLines &&
            seen_lines[0] + seen_lines[1] + (pick_read ? FullWriteLines : 0) < OpenLines;
      end
    end

    `FDL_ASSERT(PickedLinesBounded, 32'(picked_lines_q[vc]) <= OutDepth * FullWriteLines)
  end

  // The pointer stays put while every request is a write that will fail. Such writes
  // pass the VC gate, so while it is closed they are the only requests, and moving the
  // pointer past them would skip the gated writes in the entries between. Every
  // HeldGrants-th such grant in a row moves it anyway, so that failing writes that keep
  // taking the entries ahead of an older one cannot hold that one back for ever.
  assign sending_request = (pick_request & ~failing) != '0;
  assign pick_advance = pick_read &&
      (sending_request || held_grants_q == HeldGrantsW'(HeldGrants - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_grants_q <= '0;
    end else if (pick_read) begin
      held_grants_q <= pick_advance ? '0 : held_grants_q + 1'b1;
    end
  end

  // The index for the successors' compares comes from its own tree, not from the grant
  dma_rr_t pick;
  logic [Entries-1:0] pick_after_q;

  assign pick = dma_rr_pick(pick_request, pick_after_q);
  assign pick_any = pick.found;
  assign pick_gnt = pick.grant;
  assign pick_entry = pick.entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_after_q <= '1;
    end else if (pick_advance) begin
      pick_after_q <= pick.after;
    end
  end

  assign pick_read = pick_any && (32'(pick_count) + 32'(pick_read_q) < OutDepth);
  assign read_o = pick_read;
  assign entry_o = pick_entry;

  // Control bits of the picked entry from the one-hot grant
  always_comb begin
    pick_bits = '0;
    for (int e = 0; e < Entries; e++) begin
      entry_bits[e] = '{
          func: func_i[e],
          vc: vc_i[e],
          ro: ro_i[e],
          xlat_needed: xlat_needed_i[e],
          xlat_done: xlat_done_i[e],
          xlat_ok: xlat_ok_i[e],
          in_reset: in_reset_i[e],
          link_lost: link_lost_i[e],
          bad: bad_i[e]
      };
      pick_bits |= {EntryBitsW{pick_gnt[e]}} & entry_bits[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= '0;
      pick_read_q <= 1'b0;
      pick_ctx_q  <= '0;
    end else begin
      ready_q     <= ready_d;
      pick_read_q <= pick_read;
      if (pick_read) begin
        pick_ctx_q <= '{
            entry: pick_entry,
            func: pick_bits.func,
            vc: pick_bits.vc,
            ro: pick_bits.ro,
            line: '0,
            len: '0,
            xlat: '{
                needed: pick_bits.xlat_needed,
                done: pick_bits.xlat_done,
                ok: pick_bits.xlat_ok,
                page: '0,
                epoch: '0
            },
            first_block: first_block_i,
            in_reset: pick_bits.in_reset,
            link_lost: pick_bits.link_lost,
            bad_shape: pick_bits.bad
        };
      end
    end
  end

  always_comb begin
    pick_word            = pick_ctx_q;
    pick_word.line       = line_i;
    pick_word.len        = len_i;

    // The translation word is written only by a lookup that answered
    if (pick_ctx_q.xlat.needed && pick_ctx_q.xlat.done && pick_ctx_q.xlat.ok) begin
      pick_word.xlat.page  = page_i;
      pick_word.xlat.epoch = epoch_i;
    end
  end

  fdl_fifo #(
      .WIDTH($bits(dma_write_pick_t)),
      .DEPTH(OutDepth)
  ) u_pick_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pick_read_q),
      .in_ready_o (pick_push_ready),
      .in_data_i  (pick_word),
      .out_valid_o(pick_valid_o),
      .out_ready_i(pick_ready_i),
      .out_data_o (pick_out),
      .count_o    (pick_count)
  );

  assign pick_o = dma_write_pick_t'(pick_out);

  //--------------------------------------------------------------------------
  // Checks

  `FDL_ASSERT(PickRoom, pick_read_q |-> pick_push_ready)
  `FDL_ASSERT(PickHeld, pick_valid_o && !pick_ready_i |=> pick_valid_o && $stable(pick_o))
  `FDL_ASSERT(
      HeldForFailing,
      pick_read && !pick_advance |-> pick_bits.in_reset || pick_bits.link_lost || pick_bits.bad)
  `FDL_ASSERT(PickGrantIndex, pick_any |-> pick_gnt == Entries'(1) << pick_entry)
  `FDL_COVER(PointerHeld, pick_read && !pick_advance)
  `FDL_COVER(HeldGrantsRunOut, pick_read && !sending_request && pick_advance)
  `FDL_ASSERT(
      PickReady,
      pick_read |-> valid_i[pick_entry] && !picked_i[pick_entry] && filled_i[pick_entry] && (!xlat_needed_i[pick_entry] || xlat_done_i[pick_entry]))

endmodule
