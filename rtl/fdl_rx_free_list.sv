// List of free storage indices, holding every index after reset. Up to PUSHES
// indices come back in a cycle, port 0 first.

`include "fdl_assert.svh"

module fdl_rx_free_list #(
    parameter int unsigned DEPTH   = 96,
    parameter int unsigned PUSHES  = 1,
    parameter int unsigned INDEX_W = $clog2(DEPTH),
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [ PUSHES-1:0]              push_i,
    input  logic [ PUSHES-1:0][INDEX_W-1:0] push_index_i,
    input  logic                            pop_i,
    output logic [INDEX_W-1:0]              pop_index_o,
    output logic                            empty_o,
    output logic [COUNT_W-1:0]              count_o
);

  localparam logic [INDEX_W-1:0] LastPtr = INDEX_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FullCount = COUNT_W'(DEPTH);

  localparam int unsigned PushCountW = $clog2(PUSHES + 1);

  logic [INDEX_W-1:0] entries_q[DEPTH];
  logic [INDEX_W-1:0] read_ptr_q, read_ptr_d;
  logic [INDEX_W-1:0] write_ptr_q, write_ptr_d;
  logic [COUNT_W-1:0] count_q, count_d;
  logic [PUSHES-1:0][INDEX_W-1:0] push_ptr;
  logic [PushCountW-1:0] pushes;

  function automatic logic [INDEX_W-1:0] ptr_step(logic [INDEX_W-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  assign pop_index_o = entries_q[read_ptr_q];
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // Each push takes the next entry after the pushes of lower ports
  always_comb begin
    logic [INDEX_W-1:0] ptr;
    ptr    = write_ptr_q;
    pushes = '0;
    for (int unsigned port = 0; port < PUSHES; port++) begin
      push_ptr[port] = ptr;
      if (push_i[port]) begin
        ptr = ptr_step(ptr);
        pushes = pushes + 1'b1;
      end
    end
    write_ptr_d = ptr;
  end

  always_comb begin
    read_ptr_d = read_ptr_q;
    if (pop_i) begin
      read_ptr_d = ptr_step(read_ptr_q);
    end
  end

  // The pop comes late, so with one push it only steps the count
  if (PUSHES == 1) begin : gen_one_push
    always_comb begin
      count_d = count_q;
      if (push_i[0] && !pop_i) begin
        count_d = count_q + 1'b1;
      end else if (pop_i && !push_i[0]) begin
        count_d = count_q - 1'b1;
      end
    end
  end else begin : gen_pushes
    always_comb begin
      count_d = count_q + COUNT_W'(pushes) - COUNT_W'(pop_i);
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
      end else begin
        for (int unsigned port = 0; port < PUSHES; port++) begin
          if (push_i[port] && push_ptr[port] == INDEX_W'(i)) begin
            entries_q[i] <= push_index_i[port];
          end
        end
      end
    end
  end

  `FDL_ASSERT(NoPopWhenEmpty, pop_i |-> !empty_o)
  `FDL_ASSERT(NoPushWhenFull, 32'(count_q) + 32'(pushes) <= 32'(FullCount) + 32'(pop_i))
  for (genvar port = 0; port < PUSHES; port++) begin : gen_push_check
    `FDL_ASSERT(PushIndexInRange, push_i[port] |-> 32'(push_index_i[port]) < DEPTH)
  end
  `FDL_ASSERT_KNOWN(CountKnown, count_q)

endmodule
