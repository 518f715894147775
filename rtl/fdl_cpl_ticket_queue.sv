// Completions of one VC waiting for earlier inbound posted writes to retire

`include "fdl_assert.svh"

module fdl_cpl_ticket_queue #(
    parameter int unsigned NUM_TAGS = fdl_pkg::NUM_TAGS,
    parameter int unsigned TagIdxW  = $clog2(NUM_TAGS)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         push_i,
    input  logic [          TagIdxW-1:0] push_tag_i,
    input  logic [fdl_pkg::TICKET_W-1:0] push_ticket_i,
    input  logic [fdl_pkg::TICKET_W-1:0] p_retired_i,
    output logic                         pop_o,
    output logic [          TagIdxW-1:0] pop_tag_o
);

  import fdl_pkg::*;

  localparam int unsigned EntryW = TagIdxW + TICKET_W;
  localparam int unsigned HeadDepth = 2;
  localparam int unsigned CountW = $clog2(NUM_TAGS + 1);

  typedef struct packed {
    logic [TagIdxW-1:0]  tag;
    logic [TICKET_W-1:0] ticket;
  } entry_t;

  entry_t push_entry;
  entry_t head_entry;
  entry_t ram_rdata;
  logic [TagIdxW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CountW-1:0] ram_count_q;
  logic read_pending_q;
  logic ram_write, ram_read;
  logic head_push, head_valid, head_ready;
  entry_t head_push_data;
  logic [$clog2(HeadDepth+1)-1:0] head_count;
  logic [TICKET_W-1:0] ticket_gap;
  logic direct;

  // The push is registered on entry, because it is decided late in the
  // completion stage. A waiting completion is released a cycle later.
  logic push_q;
  entry_t push_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q       <= 1'b0;
      push_entry_q <= '0;
    end else begin
      push_q <= push_i;
      if (push_i) begin
        push_entry_q <= '{tag: push_tag_i, ticket: push_ticket_i};
      end
    end
  end

  assign push_entry = push_entry_q;

  // The head buffer is fed straight from a push while nothing older sits in the
  // RAM, so entries stay in order.
  assign direct = push_q && ram_count_q == '0 && !read_pending_q && head_count < ($clog2(
      HeadDepth + 1
  ))'(HeadDepth);
  assign ram_write = push_q && !direct;
  assign ram_read = ram_count_q != '0 && (head_count + ($clog2(
      HeadDepth + 1
  ))'(read_pending_q)) < ($clog2(
      HeadDepth + 1
  ))'(HeadDepth);

  assign head_push = direct || read_pending_q;
  assign head_push_data = read_pending_q ? ram_rdata : push_entry;

  fdl_ram_1r1w #(
      .WIDTH(EntryW),
      .DEPTH(NUM_TAGS)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_entry),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  fdl_fifo #(
      .WIDTH(EntryW),
      .DEPTH(HeadDepth)
  ) u_head (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (head_push),
      .in_ready_o (head_ready),
      .in_data_i  (head_push_data),
      .out_valid_o(head_valid),
      .out_ready_i(pop_o),
      .out_data_o (head_entry),
      .count_o    (head_count)
  );

  // Release once p_retired has reached the ticket
  assign ticket_gap = p_retired_i - head_entry.ticket;
  assign pop_o = head_valid && !ticket_gap[TICKET_W-1];
  assign pop_tag_o = head_entry.tag;

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      ram_count_q    <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= (wr_ptr_q == TagIdxW'(NUM_TAGS - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == TagIdxW'(NUM_TAGS - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      ram_count_q    <= ram_count_q + CountW'(ram_write) - CountW'(ram_read);
      read_pending_q <= ram_read;
    end
  end

  // Each tag waits at most once, so the RAM never fills
  `FDL_ASSERT(RamNotFull, ram_write |-> ram_count_q < CountW'(NUM_TAGS))
  `FDL_ASSERT(HeadTakesPush, head_push |-> head_ready)
  `FDL_ASSERT_KNOWN(PopKnown, pop_o)

endmodule
