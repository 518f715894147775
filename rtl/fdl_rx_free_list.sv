// List of free storage indices, holding every index after reset

`include "fdl_assert.svh"

module fdl_rx_free_list #(
    parameter int unsigned DEPTH   = 96,
    parameter int unsigned INDEX_W = $clog2(DEPTH),
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [INDEX_W-1:0] push_index_i,
    input  logic               pop_i,
    output logic [INDEX_W-1:0] pop_index_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam logic [INDEX_W-1:0] LastPtr = INDEX_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FullCount = COUNT_W'(DEPTH);

  logic [INDEX_W-1:0] entries_q[DEPTH];
  logic [INDEX_W-1:0] read_ptr_q, read_ptr_d;
  logic [INDEX_W-1:0] write_ptr_q, write_ptr_d;
  logic [COUNT_W-1:0] count_q, count_d;

  assign pop_index_o = entries_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  always_comb begin
    read_ptr_d  = read_ptr_q;
    write_ptr_d = write_ptr_q;
    count_d     = count_q;
    if (pop_i) begin
      read_ptr_d = (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
    end
    if (push_i) begin
      write_ptr_d = (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
    end
    if (push_i && !pop_i) begin
      count_d = count_q + 1'b1;
    end else if (pop_i && !push_i) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= FullCount;
    end else begin
      read_ptr_q  <= read_ptr_d;
      write_ptr_q <= write_ptr_d;
      count_q     <= count_d;
    end
  end

  // Entries start as the identity so that the list is full out of reset
  for (genvar i = 0; i < DEPTH; i++) begin : gen_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entries_q[i] <= INDEX_W'(i);
      end else if (push_i && write_ptr_q == INDEX_W'(i)) begin
        entries_q[i] <= push_index_i;
      end
    end
  end

  `FDL_ASSERT(NoPopWhenEmpty, pop_i |-> !empty_o)
  `FDL_ASSERT(NoPushWhenFull, push_i |-> (count_q != FullCount) || pop_i)
  `FDL_ASSERT(PushIndexInRange, push_i |-> 32'(push_index_i) < DEPTH)
  `FDL_ASSERT_KNOWN(CountKnown, count_q)

endmodule
