// Flop FIFO with valid/ready on both sides and first-word fall-through
//
// With REGISTERED_HEAD the oldest word waits in a register of its own and the other
// DEPTH - 1 words in the ring, so out_data_o comes straight from flops. The ports behave
// the same in both forms, cycle for cycle.

`include "fdl_assert.svh"

module fdl_fifo #(
    parameter int unsigned WIDTH           = 8,
    parameter int unsigned DEPTH           = 4,
    parameter bit          REGISTERED_HEAD = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          WIDTH-1:0] in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          WIDTH-1:0] out_data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned RingDepth = REGISTERED_HEAD ? DEPTH - 1 : DEPTH;
  localparam int unsigned PtrWidth = (RingDepth > 1) ? $clog2(RingDepth) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(RingDepth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic [WIDTH-1:0] storage_q[RingDepth];
  logic [PtrWidth-1:0] write_ptr_d, write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_d, read_ptr_q;
  logic [CountWidth-1:0] count_d, count_q;
  logic push, pop, ring_push, ring_pop;
  logic out_of_reset_q;

  if (DEPTH == 0) begin : gen_depth_check
    $error("fdl_fifo: DEPTH must be at least 1");
  end
  if (REGISTERED_HEAD && DEPTH < 2) begin : gen_head_depth_check
    $error("fdl_fifo: a registered head needs DEPTH of at least 2");
  end

  // Ready stays low while in reset, because an empty FIFO would otherwise offer
  // to accept a transfer that the reset then loses.
  assign in_ready_o = out_of_reset_q && (count_q != FullCount);
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Head
  if (REGISTERED_HEAD) begin : gen_head
    logic [WIDTH-1:0] head_q;
    logic head_valid_q, to_head;

    // A push goes straight to the head when the ring will be empty behind it
    assign to_head   = (count_q == '0) || (pop && count_q == CountWidth'(1));
    assign ring_push = push && !to_head;
    assign ring_pop  = pop && count_q > CountWidth'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
      end else begin
        head_valid_q <= count_d != '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ring_pop) begin
        head_q <= storage_q[read_ptr_q];
      end else if (push && to_head) begin
        head_q <= in_data_i;
      end
    end

    assign out_valid_o = head_valid_q;
    assign out_data_o  = head_q;

    `FDL_ASSERT(HeadValidMatches, head_valid_q == (count_q != '0))
  end else begin : gen_ring_head
    assign ring_push   = push;
    assign ring_pop    = pop;
    assign out_valid_o = (count_q != '0);
    assign out_data_o  = storage_q[read_ptr_q];
  end

  // Pointers and occupancy
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;

    if (ring_push) begin
      write_ptr_d = (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
    end
    if (ring_pop) begin
      read_ptr_d = (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end

    // A word pushed in the flush cycle is accepted and dropped with the rest
    if (flush_i) begin
      write_ptr_d = '0;
      read_ptr_d  = '0;
      count_d     = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      count_q        <= '0;
    end else begin
      out_of_reset_q <= 1'b1;
      write_ptr_q    <= write_ptr_d;
      read_ptr_q     <= read_ptr_d;
      count_q        <= count_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (ring_push && !flush_i) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  // Handshakes and occupancy
`ifndef SYNTHESIS
  logic [CountWidth-1:0] pointer_distance, ring_count;
  logic out_stalled;

  assign pointer_distance = CountWidth'((write_ptr_q >= read_ptr_q) ?
      int'(write_ptr_q) - int'(read_ptr_q) :
      int'(RingDepth) + int'(write_ptr_q) - int'(read_ptr_q));
  assign ring_count = (REGISTERED_HEAD && count_q != '0) ? count_q - 1'b1 : count_q;
  assign out_stalled = out_valid_o && !out_ready_i && !flush_i;
`endif

  `FDL_ASSERT(NoPushWhenFull, push |-> count_q < FullCount)
  `FDL_ASSERT(NoPopWhenEmpty, pop |-> count_q > 0)
  `FDL_ASSERT(CountMatchesPointers,
              pointer_distance == ((ring_count == CountWidth'(RingDepth)) ? '0 : ring_count))
  `FDL_ASSERT(OutputHeld, out_stalled |=> out_valid_o && $stable(out_data_o))
  `FDL_ASSERT_KNOWN(CountKnown, count_q)
  `FDL_ASSERT(HeadKnown, out_valid_o |-> !$isunknown(out_data_o))
  `FDL_COVER(SeenFull, count_q == FullCount)
  `FDL_COVER(PushPopWhenFull, in_valid_i && pop && count_q == FullCount)

endmodule
