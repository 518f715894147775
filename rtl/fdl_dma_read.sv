// DMA read path: AXI AR split into 256-byte read requests, one tag each
//
// A read is split as it is accepted, and each piece takes its tracker tag then,
// so R comes back in ARID order whatever order the requests leave in. The read
// then waits in the read table for its own translation and for room in its
// function's share of the transmit queues, and the sender queues its requests,
// or cancels their tags when the read fails.

`include "fdl_assert.svh"

module fdl_dma_read #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [  fdl_pkg::AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [fdl_pkg::AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [                    7:0] s_axi_arlen_i,
    input  logic [                    2:0] s_axi_arsize_i,
    input  logic [                    1:0] s_axi_arburst_i,
    input  logic [fdl_pkg::AXI_USER_W-1:0] s_axi_aruser_i,
    input  logic                           s_axi_arvalid_i,
    output logic                           s_axi_arready_o,

    input logic               [                 7:0] tc_vc_map_i,
    input logic                                      link_up_i,
    input fdl_pkg::func_vec_t                        func_in_reset_i,
    input fdl_pkg::func_vec_t                        func_contained_i,
    input fdl_pkg::func_vec_t                        bus_master_i,
    input fdl_pkg::func_vec_t                        ats_enable_i,
    input fdl_pkg::func_vec_t [fdl_pkg::NUM_VCS-1:0] posted_stall_i,

    output logic               lookup_valid_o,
    output fdl_pkg::atc_req_t  lookup_o,
    input  logic               lookup_ready_i,
    input  logic               result_valid_i,
    input  fdl_pkg::atc_rsp_t  result_i,
    output logic               release_valid_o,
    output fdl_pkg::xlat_tag_t release_o,
    input  logic               release_ready_i,

    output logic                                     dma_rd_valid_o,
    output fdl_pkg::txq_desc_t                       dma_rd_o,
    input  logic                                     dma_rd_ready_i,
    input  logic                                     np_done_i,
    input  logic               [fdl_pkg::FUNC_W-1:0] np_done_func_i,

    input  logic                                            tag_valid_i,
    input  logic                      [ fdl_pkg::TAG_W-1:0] tag_i,
    input  logic                      [ fdl_pkg::GEN_W-1:0] tag_gen_i,
    output logic                                            tag_alloc_o,
    output fdl_dma_pkg::dma_tag_req_t                       tag_req_o,
    output logic                                            tag_sent_valid_o,
    output logic                      [ fdl_pkg::TAG_W-1:0] tag_sent_o,
    output logic                      [fdl_pkg::FUNC_W-1:0] tag_sent_func_o,
    output logic                                            tag_cancel_valid_o,
    output logic                      [ fdl_pkg::TAG_W-1:0] tag_cancel_o,

    output fdl_pkg::err_event_t err_o,
    input  logic                err_ready_i,
    output fdl_pkg::func_vec_t  func_busy_o
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned EntryW = DMA_READ_ENTRY_W;
  localparam int unsigned WordAddrW = EntryW + DMA_CHUNK_IDX_W - 2;
  localparam int unsigned WordW = DMA_CHUNKS_PER_WORD * $bits(dma_chunk_tag_t);

  dma_axi_req_t ar_in;
  func_vec_t blocked_funcs;

  assign ar_in = '{
          id: s_axi_arid_i,
          addr: s_axi_araddr_i,
          len: s_axi_arlen_i,
          size: s_axi_arsize_i,
          burst: s_axi_arburst_i,
          user: s_axi_aruser_i
      };

  assign blocked_funcs = func_in_reset_i | func_contained_i | ~bus_master_i | {$bits(
      func_vec_t
  ) {!link_up_i}};

  //--------------------------------------------------------------------------
  // Splitter

  logic entry_valid;
  logic [EntryW-1:0] entry;
  func_vec_t entries_full, tags_full;
  logic alloc;
  logic [EntryW-1:0] alloc_entry;
  logic [FUNC_W-1:0] alloc_func;
  logic alloc_ats;
  logic [DMA_CHUNK_IDX_W-1:0] alloc_chunks_m1;
  dma_read_fields_t alloc_fields;
  logic split_done;
  logic [EntryW-1:0] split_done_entry;
  logic chunk_we, chunk_re;
  logic [WordAddrW-1:0] chunk_waddr, chunk_raddr;
  logic [WordW-1:0] chunk_wdata, chunk_rdata;
  func_vec_t split_busy, table_busy, send_busy;

  fdl_dma_read_split #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_split (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ar_valid_i        (s_axi_arvalid_i),
      .ar_ready_o        (s_axi_arready_o),
      .ar_i              (ar_in),
      .ats_enable_i      (ats_enable_i),
      .blocked_i         (blocked_funcs),
      .entry_valid_i     (entry_valid),
      .entry_i           (entry),
      .entries_full_i    (entries_full),
      .tags_full_i       (tags_full),
      .alloc_o           (alloc),
      .alloc_entry_o     (alloc_entry),
      .alloc_func_o      (alloc_func),
      .alloc_ats_o       (alloc_ats),
      .alloc_chunks_m1_o (alloc_chunks_m1),
      .alloc_fields_o    (alloc_fields),
      .split_done_o      (split_done),
      .split_done_entry_o(split_done_entry),
      .tag_valid_i       (tag_valid_i),
      .tag_i             (tag_i),
      .tag_gen_i         (tag_gen_i),
      .tag_alloc_o       (tag_alloc_o),
      .tag_req_o         (tag_req_o),
      .chunk_we_o        (chunk_we),
      .chunk_waddr_o     (chunk_waddr),
      .chunk_wdata_o     (chunk_wdata),
      .err_o             (err_o),
      .err_ready_i       (err_ready_i),
      .func_busy_o       (split_busy)
  );

  // Tags of every piece, four to a word under the entry's number
  fdl_ram_1r1w #(
      .WIDTH(WordW),
      .DEPTH(DMA_READ_ENTRIES * DMA_READ_CHUNKS / DMA_CHUNKS_PER_WORD)
  ) u_chunks (
      .clk_i  (clk_i),
      .we_i   (chunk_we),
      .waddr_i(chunk_waddr),
      .wdata_i(chunk_wdata),
      .re_i   (chunk_re),
      .raddr_i(chunk_raddr),
      .rdata_o(chunk_rdata)
  );

  //--------------------------------------------------------------------------
  // Table

  logic send_valid, send_room;
  dma_read_send_t send;
  logic chunk_done;
  logic [FUNC_W-1:0] chunk_done_func;
  logic end_valid, end_marked;
  logic [EntryW-1:0] end_entry;
  logic uncount;
  logic [FUNC_W-1:0] uncount_func;

  fdl_dma_read_table #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .blocked_i         (blocked_funcs),
      .tc_vc_map_i       (tc_vc_map_i),
      .posted_stall_i    (posted_stall_i),
      .entry_valid_o     (entry_valid),
      .entry_o           (entry),
      .entries_full_o    (entries_full),
      .tags_full_o       (tags_full),
      .alloc_i           (alloc),
      .alloc_entry_i     (alloc_entry),
      .alloc_func_i      (alloc_func),
      .alloc_ats_i       (alloc_ats),
      .alloc_chunks_m1_i (alloc_chunks_m1),
      .alloc_fields_i    (alloc_fields),
      .split_done_i      (split_done),
      .split_done_entry_i(split_done_entry),
      .lookup_valid_o    (lookup_valid_o),
      .lookup_o          (lookup_o),
      .lookup_ready_i    (lookup_ready_i),
      .result_valid_i    (result_valid_i),
      .result_i          (result_i),
      .send_valid_o      (send_valid),
      .send_o            (send),
      .send_room_i       (send_room),
      .chunk_done_i      (chunk_done),
      .chunk_done_func_i (chunk_done_func),
      .end_valid_i       (end_valid),
      .end_entry_i       (end_entry),
      .end_marked_i      (end_marked),
      .np_done_i         (np_done_i),
      .np_done_func_i    (np_done_func_i),
      .uncount_i         (uncount),
      .uncount_func_i    (uncount_func),
      .release_valid_o   (release_valid_o),
      .release_o         (release_o),
      .release_ready_i   (release_ready_i),
      .func_busy_o       (table_busy)
  );

  //--------------------------------------------------------------------------
  // Sender

  fdl_dma_read_send u_send (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tc_vc_map_i      (tc_vc_map_i),
      .link_up_i        (link_up_i),
      .blocked_i        (blocked_funcs),
      .load_valid_i     (send_valid),
      .load_i           (send),
      .load_room_o      (send_room),
      .chunk_re_o       (chunk_re),
      .chunk_raddr_o    (chunk_raddr),
      .chunk_rdata_i    (chunk_rdata),
      .dma_rd_valid_o   (dma_rd_valid_o),
      .dma_rd_o         (dma_rd_o),
      .dma_rd_ready_i   (dma_rd_ready_i),
      .sent_valid_o     (tag_sent_valid_o),
      .sent_tag_o       (tag_sent_o),
      .sent_func_o      (tag_sent_func_o),
      .cancel_valid_o   (tag_cancel_valid_o),
      .cancel_tag_o     (tag_cancel_o),
      .uncount_o        (uncount),
      .uncount_func_o   (uncount_func),
      .chunk_done_o     (chunk_done),
      .chunk_done_func_o(chunk_done_func),
      .end_valid_o      (end_valid),
      .end_entry_o      (end_entry),
      .end_marked_o     (end_marked),
      .func_busy_o      (send_busy)
  );

  assign func_busy_o = split_busy | table_busy | send_busy;

  `FDL_ASSERT_KNOWN(ArReadyKnown, s_axi_arready_o)
  `FDL_ASSERT_KNOWN(TagAllocKnown, tag_alloc_o)
  `FDL_ASSERT(RequestKeepsBusy, dma_rd_valid_o |-> func_busy_o[dma_rd_o.func])

endmodule
