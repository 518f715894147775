// Flop FIFO with valid/ready on both sides and first-word fall-through

`include "fdl_assert.svh"

module fdl_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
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

  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PtrWidth-1:0] write_ptr_d, write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_d, read_ptr_q;
  logic [CountWidth-1:0] count_d, count_q;
  logic push, pop;
  logic out_of_reset_q;

  if (DEPTH == 0) begin : gen_depth_check
    $error("fdl_fifo: DEPTH must be at least 1");
  end

  // Ready stays low while in reset, because an empty FIFO would otherwise offer
  // to accept a transfer that the reset then loses.
  assign in_ready_o = out_of_reset_q && (count_q != FullCount);
  assign out_valid_o = (count_q != '0);
  assign out_data_o = storage_q[read_ptr_q];
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Pointers and occupancy
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;

    if (push) begin
      write_ptr_d = (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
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
    if (push && !flush_i) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  // Handshakes and occupancy
`ifndef SYNTHESIS
  logic [CountWidth-1:0] pointer_distance;
  logic out_stalled;

  assign pointer_distance = CountWidth'((write_ptr_q >= read_ptr_q) ?
      int'(write_ptr_q) - int'(read_ptr_q) : int'(DEPTH) + int'(write_ptr_q) - int'(read_ptr_q));
  assign out_stalled = out_valid_o && !out_ready_i && !flush_i;
`endif

  `FDL_ASSERT(NoPushWhenFull, push |-> count_q < FullCount)
  `FDL_ASSERT(NoPopWhenEmpty, pop |-> count_q > 0)
  `FDL_ASSERT(CountMatchesPointers, pointer_distance == ((count_q == FullCount) ? '0 : count_q))
  `FDL_ASSERT(OutputHeld, out_stalled |=> out_valid_o && $stable(out_data_o))
  `FDL_ASSERT_KNOWN(CountKnown, count_q)
  `FDL_ASSERT(HeadKnown, out_valid_o |-> !$isunknown(out_data_o))
  `FDL_COVER(SeenFull, count_q == FullCount)
  `FDL_COVER(PushPopWhenFull, in_valid_i && pop && count_q == FullCount)

endmodule
