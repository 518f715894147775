// Lookups of accepted DMA requests in acceptance order, read from their slots

`include "fdl_assert.svh"

module fdl_dma_lookup_queue #(
    parameter int unsigned SLOTS = 8,
    parameter logic WRITE = 1'b0,
    localparam int unsigned SlotW = $clog2(SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                  push_i,
    input logic                      [SlotW-1:0] push_slot_i,
    input fdl_dma_pkg::dma_axi_req_t             slot_req_i [SLOTS],

    output logic              lookup_valid_o,
    output fdl_pkg::atc_req_t lookup_o,
    input  logic              lookup_ready_i
);

  import fdl_pkg::*;

  logic push_ready;
  logic [SlotW-1:0] lookup_slot;
  logic [SlotW:0] count_unused;

  // Every slot has room, so a push is never refused
  fdl_fifo #(
      .WIDTH(SlotW),
      .DEPTH(SLOTS)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (push_ready),
      .in_data_i  (push_slot_i),
      .out_valid_o(lookup_valid_o),
      .out_ready_i(lookup_ready_i),
      .out_data_o (lookup_slot),
      .count_o    (count_unused)
  );

  // The slot keeps its request until the result, so the lookup reads it there
  assign lookup_o = '{
          id: lookup_slot,
          func: slot_req_i[lookup_slot].user[FUNC_W-1:0],
          page: slot_req_i[lookup_slot].addr[AXI_ADDR_W-1:PAGE_SHIFT],
          write: WRITE
      };

  `FDL_ASSERT(PushRoom, push_i |-> push_ready)
  `FDL_ASSERT(LookupHeld, lookup_valid_o && !lookup_ready_i |=> lookup_valid_o && $stable(lookup_o))

endmodule
