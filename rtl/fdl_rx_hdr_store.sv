// Receive buffer header store: four banks of one-port RAM holding the record
// of every queued TLP, each with its list of free slots. Each cycle the posted
// side and the non-posted side may each read the head record of one queue,
// from different banks and never from a bank being written, into a small
// record FIFO per queue that the dispatch engines take from. The record of a
// TLP that link down cut off is written again with its cut mark. A posted slot
// is free once its record is read, and a non-posted one once the engine is
// done with it, since a request held for its completion share keeps its slot.

`include "fdl_assert.svh"

module fdl_rx_hdr_store
  import fdl_pkg::*;
  import fdl_rx_pkg::*;
#(
    localparam int unsigned QueueCountW = $clog2(RX_HDR_CREDITS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Free slots, taken at allocation
    output logic [RX_HDR_BANKS-1:0]                    hdr_free_empty_o,
    output logic [RX_HDR_BANKS-1:0][RX_HDR_ADDR_W-1:0] hdr_free_index_o,
    input  logic [RX_HDR_BANKS-1:0]                    hdr_free_pop_i,

    // Header writes a cycle after allocation, and the banks they use
    input logic          [             1:0] hdr_write_valid_i,
    input rx_hdr_write_t [             1:0] hdr_write_i,
    input logic          [RX_HDR_BANKS-1:0] hdr_bank_written_i,

    // TLPs still arriving on each lane, whose records may not be read yet
    input logic [1:0]                open_valid_i,
    input logic [1:0][RX_SLOT_W-1:0] open_slot_i,

    // Open TLP cut off by link down
    input logic       cut_valid_i,
    input logic       cut_lane_i,
    input logic [2:0] cut_lines_i,

    // Queue heads
    input  logic [RX_NUM_QUEUES-1:0][  RX_SLOT_W-1:0] queue_head_i,
    input  logic [RX_NUM_QUEUES-1:0][QueueCountW-1:0] queue_count_i,
    output logic [RX_NUM_QUEUES-1:0]                  dequeue_o,

    // Head records of each queue, to the dispatch engines, with the slot and
    // the held marks of a non-posted one
    output logic      [RX_NUM_QUEUES-1:0]                rec_valid_o,
    output rx_rec_t   [RX_NUM_QUEUES-1:0]                rec_head_o,
    output logic      [RX_NUM_QUEUES-1:0][RX_SLOT_W-1:0] rec_slot_o,
    output rx_marks_t [RX_NUM_QUEUES-1:0]                rec_marks_o,
    input  logic      [RX_NUM_QUEUES-1:0]                rec_pop_i,

    // Marks and number of a non-posted slot read in the cycle before
    output logic      [RX_SLOT_W-1:0] held_slot_o,
    input  rx_marks_t                 held_marks_i,
    input  logic      [ RX_SEQ_W-1:0] held_seq_i,

    // Non-posted slot that the engine is done with
    input logic                 np_free_i,
    input logic [RX_SLOT_W-1:0] np_free_slot_i
);

  localparam int unsigned HdrFifoDepth = 3;
  localparam int unsigned HdrCountW = $clog2(HdrFifoDepth + 1);
  localparam int unsigned HdrFreeCountW = $clog2(RX_HDR_BANK_DEPTH + 1);
  localparam int unsigned SidePosted = 0;
  localparam int unsigned SideNonPosted = 1;

  logic [RX_HDR_BANKS-1:0] hdr_free_empty;
  logic [RX_HDR_BANKS-1:0][RX_HDR_ADDR_W-1:0] hdr_free_index;
  logic [RX_HDR_BANKS-1:0] hdr_free_pop;
  logic posted_free_q;
  logic [RX_SLOT_W-1:0] posted_free_slot_q;
  logic np_free_q;
  logic [RX_SLOT_W-1:0] np_free_slot_q;
  logic [RX_SLOT_W-1:0] np_read_slot_q;
  logic [RX_HDR_BANKS-1:0][HdrFreeCountW-1:0] unused_hdr_free_count;
  logic [1:0] hdr_write_valid_q;
  rx_hdr_write_t [1:0] hdr_write_q;
  logic [1:0] open_valid_q;
  logic [1:0][RX_SLOT_W-1:0] open_slot_q;
  logic [RX_NUM_QUEUES-1:0][RX_SLOT_W-1:0] queue_head_q;
  logic [RX_NUM_QUEUES-1:0][QueueCountW-1:0] queue_count_q;
  logic [RX_NUM_QUEUES-1:0] dequeue;
  logic [RX_HDR_BANKS-1:0] hdr_bank_written;

  logic [RX_NUM_QUEUES-1:0] queue_ready;
  logic [RX_NUM_QUEUES-1:0] hdr_read_q;
  logic [RX_NUM_QUEUES-1:0][RX_HDR_BANK_W-1:0] hdr_read_bank_q;
  logic [1:0] side_rr_q, side_rr_d;
  logic [1:0] side_read;
  logic [1:0][RX_QUEUE_W-1:0] side_queue;
  logic [RX_HDR_BANKS-1:0] hdr_bank_read;
  logic [RX_HDR_BANKS-1:0][RX_HDR_ADDR_W-1:0] hdr_read_addr;
  rx_rec_t [RX_HDR_BANKS-1:0] hdr_rdata;
  logic [RX_NUM_QUEUES-1:0] rec_valid;
  rx_rec_t [RX_NUM_QUEUES-1:0] rec_head;
  logic [RX_NUM_QUEUES-1:0] rec_pop;
  logic [RX_NUM_QUEUES-1:0][HdrCountW-1:0] rec_count;
  logic [RX_NUM_QUEUES-1:0] rec_in_ready;

  assign hdr_bank_written = hdr_bank_written_i;
  assign hdr_free_empty_o = hdr_free_empty;
  assign hdr_free_index_o = hdr_free_index;
  assign hdr_free_pop = hdr_free_pop_i;
  assign hdr_write_valid_q = hdr_write_valid_i;
  assign hdr_write_q = hdr_write_i;
  assign open_valid_q = open_valid_i;
  assign open_slot_q = open_slot_i;
  assign queue_head_q = queue_head_i;
  assign queue_count_q = queue_count_i;
  assign dequeue_o = dequeue;
  assign rec_valid_o = rec_valid;
  assign rec_head_o = rec_head;
  assign rec_pop = rec_pop_i;

  for (genvar q = 0; q < RX_NUM_QUEUES; q++) begin : gen_queue_ready
    logic [RX_SLOT_W-1:0] head_slot;
    assign head_slot = queue_head_q[q];
    assign queue_ready[q] = (queue_count_q[q] != '0)
        && !(open_valid_q[0] && open_slot_q[0] == head_slot)
        && !(open_valid_q[1] && open_slot_q[1] == head_slot)
        && !hdr_bank_written[head_slot[RX_HDR_BANK_W-1:0]]
        && (32'(rec_count[q]) + 32'(hdr_read_q[q]) < HdrFifoDepth);
  end

  // The posted side reads first; the non-posted side takes another bank
  always_comb begin
    logic [RX_HDR_BANK_W-1:0] posted_bank;
    side_read  = '0;
    side_queue = '0;
    side_rr_d  = side_rr_q;
    dequeue    = '0;
    posted_bank = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      logic [RX_QUEUE_W-1:0] q0;
      logic [RX_QUEUE_W-1:0] q1;
      logic ok0;
      logic ok1;
      q0  = {1'b0, 1'(s)};
      q1  = {1'b1, 1'(s)};
      ok0 = queue_ready[q0];
      ok1 = queue_ready[q1];
      if (s == SideNonPosted && side_read[SidePosted]) begin
        ok0 = ok0 && (queue_head_q[q0][RX_HDR_BANK_W-1:0] != posted_bank);
        ok1 = ok1 && (queue_head_q[q1][RX_HDR_BANK_W-1:0] != posted_bank);
      end
      if (ok0 || ok1) begin
        side_read[s] = 1'b1;
        side_queue[s] = (ok0 && ok1) ? (side_rr_q[s] ? q1 : q0) : (ok1 ? q1 : q0);
        side_rr_d[s] = !side_queue[s][1];
        dequeue[side_queue[s]] = 1'b1;
      end
      if (s == SidePosted) begin
        posted_bank = queue_head_q[side_queue[s]][RX_HDR_BANK_W-1:0];
      end
    end
  end

  always_comb begin
    hdr_bank_read = '0;
    hdr_read_addr = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      logic [RX_SLOT_W-1:0] slot;
      slot = queue_head_q[side_queue[s]];
      if (side_read[s]) begin
        hdr_bank_read[slot[RX_HDR_BANK_W-1:0]] = 1'b1;
        hdr_read_addr[slot[RX_HDR_BANK_W-1:0]] = slot[RX_SLOT_W-1:RX_HDR_BANK_W];
      end
    end
  end

  // A posted slot goes back to its free list the cycle after its record is
  // read, and a non-posted one the cycle after the engine pops it without
  // holding it, to keep the read choice and the pop off the list counters.
  // Its credit returns only once the TLP has left, which is always later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_free_q <= 1'b0;
      np_free_q     <= 1'b0;
    end else begin
      posted_free_q <= side_read[SidePosted];
      np_free_q     <= np_free_i;
    end
  end

  always_ff @(posedge clk_i) begin
    posted_free_slot_q <= queue_head_q[side_queue[SidePosted]];
    np_free_slot_q     <= np_free_slot_i;
    np_read_slot_q     <= queue_head_q[side_queue[SideNonPosted]];
  end

  assign held_slot_o = np_read_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_rr_q  <= '0;
      hdr_read_q <= '0;
    end else begin
      side_rr_q  <= side_rr_d;
      hdr_read_q <= dequeue;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < RX_NUM_QUEUES; q++) begin
      hdr_read_bank_q[q] <= queue_head_q[q][RX_HDR_BANK_W-1:0];
    end
  end

  // Last record written on each lane, which is the open TLP's own. The patch
  // always has its bank alone, because nothing is allocated as a lane is cut.
  rx_hdr_write_t [1:0] last_write_q;
  rx_hdr_write_t patch;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (hdr_write_valid_q[lane]) begin
        last_write_q[lane] <= hdr_write_q[lane];
      end
    end
  end

  always_comb begin
    patch = last_write_q[cut_lane_i];
    patch.rec.cut_off = 1'b1;
    patch.rec.cut_lines = cut_lines_i;
  end

  `FDL_ASSERT(PatchAlone, cut_valid_i |-> hdr_write_valid_q == '0)
  `FDL_ASSERT(PatchOpenSlot, cut_valid_i |-> {patch.addr, patch.bank} == open_slot_q[cut_lane_i])

  for (genvar b = 0; b < RX_HDR_BANKS; b++) begin : gen_hdr_bank
    logic write_sel;
    logic write_lane;
    logic write_patch;
    logic [RX_HDR_ADDR_W-1:0] write_addr;
    rx_rec_t write_rec;
    logic [1:0] free_push;
    logic [1:0][RX_HDR_ADDR_W-1:0] free_push_index;
    assign write_lane = hdr_write_valid_q[1] && hdr_write_q[1].bank == RX_HDR_BANK_W'(b);
    assign write_patch = cut_valid_i && patch.bank == RX_HDR_BANK_W'(b);
    assign write_sel = write_lane || write_patch
        || (hdr_write_valid_q[0] && hdr_write_q[0].bank == RX_HDR_BANK_W'(b));
    assign write_addr = write_patch ? patch.addr : hdr_write_q[write_lane].addr;
    assign write_rec = write_patch ? patch.rec : hdr_write_q[write_lane].rec;

    assign free_push[0] = posted_free_q
        && posted_free_slot_q[RX_HDR_BANK_W-1:0] == RX_HDR_BANK_W'(b);
    assign free_push[1] = np_free_q && np_free_slot_q[RX_HDR_BANK_W-1:0] == RX_HDR_BANK_W'(b);
    assign free_push_index[0] = posted_free_slot_q[RX_SLOT_W-1:RX_HDR_BANK_W];
    assign free_push_index[1] = np_free_slot_q[RX_SLOT_W-1:RX_HDR_BANK_W];

    fdl_rx_free_list #(
        .DEPTH (RX_HDR_BANK_DEPTH),
        .PUSHES(2)
    ) u_hdr_free (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (free_push),
        .push_index_i(free_push_index),
        .pop_i       (hdr_free_pop[b]),
        .pop_index_o (hdr_free_index[b]),
        .empty_o     (hdr_free_empty[b]),
        .count_o     (unused_hdr_free_count[b])
    );

    fdl_ram_1p #(
        .WIDTH($bits(rx_rec_t)),
        .DEPTH(RX_HDR_BANK_DEPTH)
    ) u_hdr_ram (
        .clk_i  (clk_i),
        .req_i  (write_sel || hdr_bank_read[b]),
        .we_i   (write_sel),
        .addr_i (write_sel ? write_addr : hdr_read_addr[b]),
        .wdata_i(write_rec),
        .rdata_o(hdr_rdata[b])
    );

    `FDL_ASSERT(ReadAvoidsWrite, !(write_sel && hdr_bank_read[b]))
    `FDL_ASSERT(OneWritePerBank,
                !(hdr_write_valid_q[0] && hdr_write_valid_q[1]
                  && hdr_write_q[0].bank == hdr_write_q[1].bank))
  end

  // A held request that came back is numbered again as it comes back, so its
  // record's number gives way to the one kept with its marks
  typedef struct packed {
    rx_marks_t            marks;
    logic [RX_SLOT_W-1:0] slot;
    rx_rec_t              rec;
  } np_head_t;

  for (genvar q = 0; q < RX_NUM_QUEUES; q++) begin : gen_rec_fifo
    if (q % 2 == SideNonPosted) begin : gen_non_posted
      np_head_t in_head;
      np_head_t out_head;

      always_comb begin
        in_head.marks = held_marks_i;
        in_head.slot  = np_read_slot_q;
        in_head.rec   = hdr_rdata[hdr_read_bank_q[q]];
        if (held_marks_i.held) begin
          in_head.rec.seq = held_seq_i;
        end
      end

      fdl_fifo #(
          .WIDTH($bits(np_head_t)),
          .DEPTH(HdrFifoDepth)
      ) u_rec_fifo (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (hdr_read_q[q]),
          .in_ready_o (rec_in_ready[q]),
          .in_data_i  (in_head),
          .out_valid_o(rec_valid[q]),
          .out_ready_i(rec_pop[q]),
          .out_data_o (out_head),
          .count_o    (rec_count[q])
      );

      assign rec_head[q] = out_head.rec;
      assign rec_slot_o[q] = out_head.slot;
      assign rec_marks_o[q] = out_head.marks;
    end else begin : gen_posted
      fdl_fifo #(
          .WIDTH($bits(rx_rec_t)),
          .DEPTH(HdrFifoDepth)
      ) u_rec_fifo (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (1'b0),
          .in_valid_i (hdr_read_q[q]),
          .in_ready_o (rec_in_ready[q]),
          .in_data_i  (hdr_rdata[hdr_read_bank_q[q]]),
          .out_valid_o(rec_valid[q]),
          .out_ready_i(rec_pop[q]),
          .out_data_o (rec_head[q]),
          .count_o    (rec_count[q])
      );

      assign rec_slot_o[q]  = '0;
      assign rec_marks_o[q] = '0;
    end

    `FDL_ASSERT(RecordHasRoom, hdr_read_q[q] |-> rec_in_ready[q])
  end

  `FDL_ASSERT(
      NonPostedFreeNotRead,
      np_free_q |-> !(side_read[SideNonPosted] && queue_head_q[side_queue[SideNonPosted]] == np_free_slot_q))

  `FDL_COVER(BothSidesRead, side_read == 2'b11)

endmodule
