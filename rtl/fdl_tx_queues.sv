// Transmit ordering queues with their header and payload storage
//
// The input stage registers every port and writes headers and payload lines into banked
// one-port stores, and each header commits its TLP into its function and VC queue. The
// scheduler picks up to one posted or completion TLP and one non-posted TLP a cycle, the
// headers are read back two cycles later together with the credit pool the credit manager
// charged, and the streamer hands them to the packer. Completions of a function in reset
// still go out. Every header read gives the TLP's room back to the count that took it, and
// is reported to the DMA bridge for its reads and to the receive buffer for the completions
// it counts.

`include "fdl_assert.svh"

module fdl_tx_queues
  import fdl_pkg::txq_desc_t, fdl_pkg::tx_chunk_t, fdl_pkg::tx_np_tlp_t, fdl_pkg::func_vec_t;
  import fdl_pkg::xlat_tag_t, fdl_pkg::stat_vec_t, fdl_pkg::txq_class_e;
  import fdl_pkg::LINE_W, fdl_pkg::TAG_W, fdl_pkg::MAX_TLP_LINES, fdl_pkg::STAT_DROP_LINKDOWN;
  import fdl_pkg::TXQ_NP, fdl_pkg::TXQ_CPL, fdl_pkg::tlp_num_lines, fdl_pkg::cpl_units;
  import fdl_credit_pkg::*;
  import fdl_txq_pkg::*;
#(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    localparam int unsigned NumMisc = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // DMA writes: lines first, then the header that commits them
    input  logic                                 dma_wr_line_valid_i,
    input  logic           [         LINE_W-1:0] dma_wr_line_i,
    output logic                                 dma_wr_line_ready_o,
    input  logic                                 dma_wr_hdr_valid_i,
    input  txq_desc_t                            dma_wr_hdr_i,
    output logic                                 dma_wr_hdr_ready_o,
    output logic           [ POSTED_COUNT_W-1:0] dma_wr_queued_o       [      2],
    // Requests of the DMA read port read back from the non-posted store
    output logic                                 np_done_o,
    output logic           [fdl_pkg::FUNC_W-1:0] np_done_func_o,
    // Translation requests read back, with their function on np_done_func_o
    output logic                                 atc_np_done_o,
    // DMA read requests
    input  logic                                 dma_rd_valid_i,
    input  txq_desc_t                            dma_rd_i,
    output logic                                 dma_rd_ready_o,
    // Completions from the AXI manager
    input  logic                                 cpl_line_valid_i,
    input  logic           [         LINE_W-1:0] cpl_line_i,
    output logic                                 cpl_line_ready_o,
    input  logic                                 cpl_hdr_valid_i,
    input  txq_desc_t                            cpl_hdr_i,
    output logic                                 cpl_hdr_ready_o,
    // Completions of a share read back from the header store, with their units
    output logic                                 cpl_share_done_o,
    output logic           [fdl_pkg::FUNC_W-1:0] cpl_share_done_func_o,
    output logic           [                1:0] cpl_share_done_units_o,
    // Single-line TLPs from the other units
    input  logic           [        NumMisc-1:0] misc_valid_i,
    input  txq_desc_t                            misc_desc_i           [NumMisc],
    input  logic           [         LINE_W-1:0] misc_line_i           [NumMisc],
    output logic           [        NumMisc-1:0] misc_ready_o,
    // Packer
    output logic           [                1:0] p_valid_o,
    output tx_chunk_t                            p_chunk_o             [      2],
    input  logic                                 p_ready_i,
    output logic                                 np_valid_o,
    output tx_np_tlp_t                           np_tlp_o,
    input  logic                                 np_ready_i,
    // Function reset and link down
    input  func_vec_t                            func_in_reset_i,
    input  logic                                 link_down_i,
    output logic                                 np_purge_valid_o,
    output logic           [          TAG_W-1:0] np_purge_tag_o,
    output xlat_tag_t                            xlat_release_o        [      2],
    // Credit manager
    input  tx_credit_ok_t                        tx_ok_i,
    output tx_debit_t                            debit_o,
    input  tx_debit_pool_t                       debit_pool_i,
    output func_vec_t                            func_busy_o,
    output func_vec_t            [fdl_pkg::NUM_VCS-1:0] posted_stall_o,
    output stat_vec_t                            stat_o
);

  localparam int unsigned PayWriters = 3;
  localparam int unsigned PcWriters = 3;
  localparam int unsigned NpWriters = 2;
  localparam int unsigned DescDepth = DESC_DEPTH;
  localparam int unsigned DescCountW = $clog2(DescDepth + 1);
  localparam int unsigned PcBankW = $clog2(PC_BANKS);
  localparam int unsigned NpBankW = $clog2(NP_BANKS);
  localparam int unsigned PayBankW = $clog2(PAY_BANKS);

  // Payload store ports
  logic pay_wr_valid[PayWriters], pay_wr_ready[PayWriters], pay_wr_grant[PayWriters];
  logic [PAY_BANKS-1:0] pay_wr_avoid[PayWriters];
  logic [LINE_W-1:0] pay_wr_data[PayWriters];
  pay_ptr_t pay_wr_ptr[PayWriters];
  logic pay_rd_valid[2];
  pay_ptr_t pay_rd_ptr[2];
  logic [LINE_W-1:0] pay_rd_data[2];
  logic pay_free_valid[MAX_TLP_LINES];
  pay_ptr_t pay_free_ptr[MAX_TLP_LINES];
  logic [PAY_BANKS-1:0] pay_read_next;

  // Header store ports
  logic pc_wr_valid[PcWriters], pc_wr_ready[PcWriters], pc_wr_grant[PcWriters];
  logic [PC_BANKS-1:0] pc_wr_avoid[PcWriters];
  logic [$bits(pc_entry_t)-1:0] pc_wr_data[PcWriters];
  logic [PC_PTR_W-1:0] pc_wr_ptr[PcWriters];
  logic [$bits(pc_entry_t)-1:0] pc_rd_data[1];
  logic np_wr_valid[NpWriters], np_wr_ready[NpWriters], np_wr_grant[NpWriters];
  logic [NP_BANKS-1:0] np_wr_avoid[NpWriters];
  logic [$bits(np_entry_t)-1:0] np_wr_data[NpWriters];
  logic [NP_PTR_W-1:0] np_wr_ptr[NpWriters];
  logic [$bits(np_entry_t)-1:0] np_rd_data[1];

  // Enqueue into the queues
  logic pc_enq_valid[PcWriters];
  logic [FV_W-1:0] pc_enq_fv[PcWriters];
  txq_class_e pc_enq_class[PcWriters];
  logic [2:0] pc_enq_lines[PcWriters];
  logic np_enq_valid[NpWriters];
  logic [FV_W-1:0] np_enq_fv[NpWriters];
  logic [NP_PTR_W-1:0] np_enq_ptr[NpWriters];
  logic [2:0] np_enq_lines[NpWriters];

  // Header read pipeline
  typedef struct packed {
    logic            valid;
    logic [FV_W-1:0] fv;
    txq_class_e      qclass;
    logic            purge;
  } read_done_t;

  pc_pop_t pc_pop, pc_read_q;
  logic pc_pop_cut, pc_read_cut_q, pc_data_cut_q;
  np_pop_t np_pop, np_read_q;
  read_done_t pc_data_q, np_data_q;
  logic [ $clog2(PAY_LINES+1)-1:0] pay_free_count;
  logic [$clog2(PC_ENTRIES+1)-1:0] pc_free_count;
  logic [$clog2(NP_ENTRIES+1)-1:0] np_free_count;
  logic [DescCountW-1:0] pc_count, np_count;
  logic pc_room, np_room;
  pc_desc_t  pc_desc;
  np_desc_t  np_desc;
  np_entry_t np_rd_entry;
  logic pc_free_valid[1], np_free_valid[1];
  logic [PC_PTR_W-1:0] pc_free_ptr[1];
  logic [NP_PTR_W-1:0] np_free_ptr[1];
  logic pc_rd_valid[1], np_rd_valid[1];
  logic [PC_PTR_W-1:0] pc_rd_ptr[1];
  logic [NP_PTR_W-1:0] np_rd_ptr[1];
  tx_chunk_t [1:0] chunks;

  // Done events
  logic p_done_valid[3];
  logic [FV_W-1:0] p_done_fv[3];
  logic func_done_valid[4];
  logic [fdl_pkg::FUNC_W-1:0] func_done[4];
  logic drop_link_down;

  func_vec_t sched_busy, func_held;
  logic gathering;

  // TLPs whose headers were read back, for the room counts
  logic posted_done_valid_q, posted_done_vc_q, posted_done_dma_q;
  logic [2:0] posted_done_lines_q;
  logic misc_cpl_done_q;
  logic [1:0] misc_np_done_q;

  fdl_tx_input u_input (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .dma_wr_line_valid_i(dma_wr_line_valid_i),
      .dma_wr_line_i      (dma_wr_line_i),
      .dma_wr_line_ready_o(dma_wr_line_ready_o),
      .dma_wr_hdr_valid_i (dma_wr_hdr_valid_i),
      .dma_wr_hdr_i       (dma_wr_hdr_i),
      .dma_wr_hdr_ready_o (dma_wr_hdr_ready_o),
      .dma_rd_valid_i     (dma_rd_valid_i),
      .dma_rd_i           (dma_rd_i),
      .dma_rd_ready_o     (dma_rd_ready_o),
      .cpl_line_valid_i   (cpl_line_valid_i),
      .cpl_line_i         (cpl_line_i),
      .cpl_line_ready_o   (cpl_line_ready_o),
      .cpl_hdr_valid_i    (cpl_hdr_valid_i),
      .cpl_hdr_i          (cpl_hdr_i),
      .cpl_hdr_ready_o    (cpl_hdr_ready_o),
      .misc_valid_i       (misc_valid_i),
      .misc_desc_i        (misc_desc_i),
      .misc_line_i        (misc_line_i),
      .misc_ready_o       (misc_ready_o),
      .pay_wr_valid_o     (pay_wr_valid),
      .pay_wr_avoid_o     (pay_wr_avoid),
      .pay_wr_data_o      (pay_wr_data),
      .pay_wr_ready_i     (pay_wr_ready),
      .pay_wr_grant_i     (pay_wr_grant),
      .pay_wr_ptr_i       (pay_wr_ptr),
      .pc_wr_valid_o      (pc_wr_valid),
      .pc_wr_avoid_o      (pc_wr_avoid),
      .pc_wr_data_o       (pc_wr_data),
      .pc_wr_ready_i      (pc_wr_ready),
      .pc_wr_grant_i      (pc_wr_grant),
      .pc_enq_fv_o        (pc_enq_fv),
      .pc_enq_class_o     (pc_enq_class),
      .pc_enq_lines_o     (pc_enq_lines),
      .np_wr_valid_o      (np_wr_valid),
      .np_wr_avoid_o      (np_wr_avoid),
      .np_wr_data_o       (np_wr_data),
      .np_wr_ready_i      (np_wr_ready),
      .np_wr_grant_i      (np_wr_grant),
      .np_enq_fv_o        (np_enq_fv),
      .np_enq_lines_o     (np_enq_lines),
      .posted_done_valid_i(posted_done_valid_q),
      .posted_done_vc_i   (posted_done_vc_q),
      .posted_done_dma_i  (posted_done_dma_q),
      .posted_done_lines_i(posted_done_lines_q),
      .dma_lines_o        (dma_wr_queued_o),
      .misc_cpl_done_i    (misc_cpl_done_q),
      .misc_np_done_i     (misc_np_done_q),
      .func_held_o        (func_held),
      .gathering_o        (gathering)
  );

  // Enqueues follow the header store grants
  assign pc_enq_valid = pc_wr_grant;
  assign np_enq_valid = np_wr_grant;
  assign np_enq_ptr   = np_wr_ptr;

  // TLPs taken at the ports and not yet enqueued, per input path (DMA write, completion,
  // DMA read, single-line ports). Each path enqueues in the order it took its TLPs, so the
  // number held when the link goes down tells how many of the next enqueues are stale.
  localparam int unsigned NumPaths = 4;
  localparam int unsigned TakenW = 3;
  logic [NumPaths-1:0] path_take, path_enq;
  logic [TakenW-1:0] taken_d[NumPaths], taken_q[NumPaths];
  logic [TakenW-1:0] stale_taken_d[NumPaths], stale_taken_q[NumPaths];
  logic [NumPaths-1:0] path_stale;
  logic pc_enq_stale[PcWriters], np_enq_stale[NpWriters];

  assign path_take = {
    |(misc_valid_i & misc_ready_o),
    dma_rd_valid_i && dma_rd_ready_o,
    cpl_hdr_valid_i && cpl_hdr_ready_o,
    dma_wr_hdr_valid_i && dma_wr_hdr_ready_o
  };
  assign path_enq = {
    pc_wr_grant[2] || np_wr_grant[1], np_wr_grant[0], pc_wr_grant[1], pc_wr_grant[0]
  };

  always_comb begin
    for (int unsigned path = 0; path < NumPaths; path++) begin
      taken_d[path] = taken_q[path] + TakenW'(path_take[path]) - TakenW'(path_enq[path]);
      path_stale[path] = link_down_i || stale_taken_q[path] != '0;
      if (link_down_i) begin
        stale_taken_d[path] = taken_d[path];
      end else begin
        stale_taken_d[path] = stale_taken_q[path] - TakenW'(path_enq[path] && stale_taken_q[path] != '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '{default: '0};
      stale_taken_q <= '{default: '0};
    end else begin
      taken_q <= taken_d;
      stale_taken_q <= stale_taken_d;
    end
  end

  assign pc_enq_stale = '{path_stale[0], path_stale[1], path_stale[3]};
  assign np_enq_stale = '{path_stale[2], path_stale[3]};

  // Stores
  fdl_tx_store #(
      .WIDTH  (LINE_W),
      .ENTRIES(PAY_LINES),
      .BANKS  (PAY_BANKS),
      .WRITERS(PayWriters),
      .READS  (2),
      .FREES  (MAX_TLP_LINES),
      .CHAINED(1'b1)
  ) u_payload (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_next_i (pay_read_next),
      .wr_valid_i  (pay_wr_valid),
      .wr_avoid_i  (pay_wr_avoid),
      .wr_data_i   (pay_wr_data),
      .wr_ready_o  (pay_wr_ready),
      .wr_grant_o  (pay_wr_grant),
      .wr_ptr_o    (pay_wr_ptr),
      .rd_valid_i  (pay_rd_valid),
      .rd_ptr_i    (pay_rd_ptr),
      .rd_data_o   (pay_rd_data),
      .free_valid_i(pay_free_valid),
      .free_ptr_i  (pay_free_ptr),
      .free_count_o(pay_free_count)
  );

  // A header is read from the register that the pop loads, so the pop names the bank of the
  // next read to the allocator
  logic [PC_BANKS-1:0] pc_read_next;
  logic [NP_BANKS-1:0] np_read_next;

  assign pc_read_next = pc_pop.valid ? PC_BANKS'(1) << pc_pop.ptr[PC_PTR_W-1-:PcBankW] : '0;
  assign np_read_next = np_pop.valid ? NP_BANKS'(1) << np_pop.ptr[NP_PTR_W-1-:NpBankW] : '0;

  assign pc_rd_valid[0] = pc_read_q.valid;
  assign pc_rd_ptr[0] = pc_read_q.ptr;
  assign pc_free_valid[0] = pc_read_q.valid;
  assign pc_free_ptr[0] = pc_read_q.ptr;

  fdl_tx_store #(
      .WIDTH  ($bits(pc_entry_t)),
      .ENTRIES(PC_ENTRIES),
      .BANKS  (PC_BANKS),
      .WRITERS(PcWriters),
      .READS  (1),
      .FREES  (1)
  ) u_pc_headers (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_next_i (pc_read_next),
      .wr_valid_i  (pc_wr_valid),
      .wr_avoid_i  (pc_wr_avoid),
      .wr_data_i   (pc_wr_data),
      .wr_ready_o  (pc_wr_ready),
      .wr_grant_o  (pc_wr_grant),
      .wr_ptr_o    (pc_wr_ptr),
      .rd_valid_i  (pc_rd_valid),
      .rd_ptr_i    (pc_rd_ptr),
      .rd_data_o   (pc_rd_data),
      .free_valid_i(pc_free_valid),
      .free_ptr_i  (pc_free_ptr),
      .free_count_o(pc_free_count)
  );

  assign np_rd_valid[0] = np_read_q.valid;
  assign np_rd_ptr[0] = np_read_q.ptr;
  assign np_free_valid[0] = np_read_q.valid;
  assign np_free_ptr[0] = np_read_q.ptr;

  fdl_tx_store #(
      .WIDTH  ($bits(np_entry_t)),
      .ENTRIES(NP_ENTRIES),
      .BANKS  (NP_BANKS),
      .WRITERS(NpWriters),
      .READS  (1),
      .FREES  (1)
  ) u_np_headers (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_next_i (np_read_next),
      .wr_valid_i  (np_wr_valid),
      .wr_avoid_i  (np_wr_avoid),
      .wr_data_i   (np_wr_data),
      .wr_ready_o  (np_wr_ready),
      .wr_grant_o  (np_wr_grant),
      .wr_ptr_o    (np_wr_ptr),
      .rd_valid_i  (np_rd_valid),
      .rd_ptr_i    (np_rd_ptr),
      .rd_data_o   (np_rd_data),
      .free_valid_i(np_free_valid),
      .free_ptr_i  (np_free_ptr),
      .free_count_o(np_free_count)
  );

  // Queues and arbiters. Room for a pick is registered, and one place is kept for the pick
  // of the cycle in which it is worked out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_room <= 1'b0;
      np_room <= 1'b0;
    end else begin
      pc_room <= int'(pc_count) + int'(pc_pop.valid) + int'(pc_read_q.valid) +
          int'(pc_data_q.valid) < DescDepth - 1;
      np_room <= int'(np_count) + int'(np_pop.valid) + int'(np_read_q.valid) +
          int'(np_data_q.valid) < DescDepth - 1;
    end
  end

  fdl_tx_sched #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .func_in_reset_i  (func_in_reset_i),
      .link_down_i      (link_down_i),
      .tx_ok_i          (tx_ok_i),
      .debit_o          (debit_o),
      .pc_enq_valid_i   (pc_enq_valid),
      .pc_enq_fv_i      (pc_enq_fv),
      .pc_enq_class_i   (pc_enq_class),
      .pc_enq_ptr_i     (pc_wr_ptr),
      .pc_enq_lines_i   (pc_enq_lines),
      .np_enq_valid_i   (np_enq_valid),
      .np_enq_fv_i      (np_enq_fv),
      .np_enq_ptr_i     (np_enq_ptr),
      .np_enq_lines_i   (np_enq_lines),
      .pc_enq_stale_i   (pc_enq_stale),
      .np_enq_stale_i   (np_enq_stale),
      .pc_room_i        (pc_room),
      .np_room_i        (np_room),
      .pc_pop_o         (pc_pop),
      .np_pop_o         (np_pop),
      .pc_pop_cut_o     (pc_pop_cut),
      .p_done_valid_i   (p_done_valid),
      .p_done_fv_i      (p_done_fv),
      .func_done_valid_i(func_done_valid),
      .func_done_i      (func_done),
      .func_busy_o      (sched_busy),
      .posted_stall_o   (posted_stall_o)
  );

  assign func_busy_o = sched_busy | func_held;

  // Header read: address one cycle after the pop, data and credit pool the cycle after.
  // Whatever passes a stage during a link down is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_read_q <= '0;
      pc_read_cut_q <= 1'b0;
      pc_data_q <= '0;
      pc_data_cut_q <= 1'b0;
      np_read_q <= '0;
      np_data_q <= '0;
    end else begin
      pc_read_q <= pc_pop;
      pc_read_cut_q <= pc_pop_cut;
      pc_data_q <= '{
          valid: pc_read_q.valid,
          fv: pc_read_q.fv,
          qclass: pc_read_q.qclass,
          purge: pc_read_q.purge || link_down_i
      };
      pc_data_cut_q <= pc_read_q.valid && (pc_read_cut_q || link_down_i);
      np_read_q <= np_pop;
      np_data_q <= '{
          valid: np_read_q.valid,
          fv: np_read_q.fv,
          qclass: TXQ_NP,
          purge: np_read_q.purge || link_down_i
      };
    end
  end

  assign np_rd_entry = np_entry_t'(np_rd_data[0]);

  always_comb begin
    pc_desc.entry = pc_entry_t'(pc_rd_data[0]);
    pc_desc.entry.hdr.sh = !pc_data_q.purge && pc_data_q.qclass != TXQ_CPL && debit_pool_i.p_shared;
    pc_desc.fv = pc_data_q.fv;
    pc_desc.purge = pc_data_q.purge;
    pc_desc.first_banks = '0;
    for (int unsigned line = 0; line < 2; line++) begin
      if (!pc_data_q.purge && 3'(line) < tlp_num_lines(pc_desc.entry.hdr)) begin
        pc_desc.first_banks[pc_desc.entry.line[line][PAY_PTR_W-1-:PayBankW]] = 1'b1;
      end
    end
    np_desc.tlp = np_rd_entry.tlp;
    np_desc.tlp.hdr.sh = !np_data_q.purge && debit_pool_i.np_shared;
    np_desc.fv = np_data_q.fv;
    np_desc.purge = np_data_q.purge;
  end

  // A TLP gives its room back once its header is read, purged or not. Its lines leave
  // without waiting for credits from here on. A completion goes back to the share of its
  // function in the receive buffer or to the misc count, and a non-posted request to the DMA
  // bridge's share or to the count of its misc port.
  logic pc_data_cpl;

  assign pc_data_cpl = pc_data_q.valid && pc_data_q.qclass == TXQ_CPL;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_done_valid_q    <= 1'b0;
      posted_done_vc_q       <= 1'b0;
      posted_done_dma_q      <= 1'b0;
      posted_done_lines_q    <= '0;
      misc_cpl_done_q        <= 1'b0;
      cpl_share_done_o       <= 1'b0;
      cpl_share_done_func_o  <= '0;
      cpl_share_done_units_o <= '0;
      misc_np_done_q         <= '0;
      np_done_o              <= 1'b0;
      np_done_func_o         <= '0;
    end else begin
      posted_done_valid_q <= pc_data_q.valid && pc_data_q.qclass != TXQ_CPL;
      posted_done_vc_q <= pc_desc.entry.hdr.vc;
      posted_done_dma_q <= pc_desc.entry.dma_room;
      posted_done_lines_q <= tlp_num_lines(pc_desc.entry.hdr);
      misc_cpl_done_q <= pc_data_cpl && !pc_desc.entry.cpl_share;
      cpl_share_done_o <= pc_data_q.valid && pc_desc.entry.cpl_share;
      cpl_share_done_func_o <= pc_data_q.fv[FV_W-1:1];
      cpl_share_done_units_o <= cpl_units(pc_desc.entry.hdr);
      misc_np_done_q <= {
        np_data_q.valid && !np_rd_entry.dma_room && np_rd_entry.atc_room,
        np_data_q.valid && !np_rd_entry.dma_room && !np_rd_entry.atc_room
      };
      np_done_o <= np_data_q.valid && np_rd_entry.dma_room;
      np_done_func_o <= np_data_q.fv[FV_W-1:1];
    end
  end

  assign atc_np_done_o = misc_np_done_q[1];

  `FDL_ASSERT(ShareIsCompletion, pc_data_q.valid && pc_desc.entry.cpl_share |-> pc_data_cpl)
  `FDL_ASSERT(DmaRoomIsPosted,
              pc_data_q.valid && pc_desc.entry.dma_room |-> pc_data_q.qclass != TXQ_CPL)
  `FDL_ASSERT(ShareUnitsInRange, cpl_share_done_o |-> cpl_share_done_units_o != '0)
  `FDL_ASSERT(NpRoomOneOwner, np_data_q.valid |-> !(np_rd_entry.dma_room && np_rd_entry.atc_room))

  // The AXI manager withdraws a completion header on offer that a link down
  // meets before any of its lines were taken
  `FDL_ASSERT(CplHdrHeld,
              cpl_hdr_valid_i && !cpl_hdr_ready_o && !link_down_i |=> cpl_hdr_valid_i && $stable
              (cpl_hdr_i))

  fdl_tx_stream u_stream (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_down_i      (link_down_i),
      .pc_in_valid_i    (pc_data_q.valid),
      .pc_in_i          (pc_desc),
      .pc_in_cut_i      (pc_data_cut_q),
      .pc_count_o       (pc_count),
      .np_in_valid_i    (np_data_q.valid),
      .np_in_i          (np_desc),
      .np_count_o       (np_count),
      .read_next_o      (pay_read_next),
      .rd_valid_o       (pay_rd_valid),
      .rd_ptr_o         (pay_rd_ptr),
      .rd_data_i        (pay_rd_data),
      .free_valid_o     (pay_free_valid),
      .free_ptr_o       (pay_free_ptr),
      .p_valid_o        (p_valid_o),
      .p_chunk_o        (chunks),
      .p_ready_i        (p_ready_i),
      .np_valid_o       (np_valid_o),
      .np_tlp_o         (np_tlp_o),
      .np_ready_i       (np_ready_i),
      .np_purge_valid_o (np_purge_valid_o),
      .np_purge_tag_o   (np_purge_tag_o),
      .xlat_release_o   (xlat_release_o),
      .p_done_valid_o   (p_done_valid),
      .p_done_fv_o      (p_done_fv),
      .func_done_valid_o(func_done_valid),
      .func_done_o      (func_done),
      .drop_link_down_o (drop_link_down)
  );

  assign p_chunk_o = '{chunks[0], chunks[1]};

  always_comb begin
    stat_o = '0;
    stat_o[STAT_DROP_LINKDOWN] = drop_link_down;
  end

  // Store occupancy: header entries are in a queue or being read, and an idle block holds
  // no payload line
  logic [PC_PTR_W:0] pc_queued_q;
  logic [NP_PTR_W:0] np_queued_q;
  logic idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_queued_q <= '0;
      np_queued_q <= '0;
    end else begin
      pc_queued_q <= pc_queued_q + (PC_PTR_W + 1)'(pc_wr_grant[0]) +
          (PC_PTR_W + 1)'(pc_wr_grant[1]) + (PC_PTR_W + 1)'(pc_wr_grant[2]) -
          (PC_PTR_W + 1)'(pc_pop.valid);
      np_queued_q <= np_queued_q + (NP_PTR_W + 1)'(np_wr_grant[0]) +
          (NP_PTR_W + 1)'(np_wr_grant[1]) - (NP_PTR_W + 1)'(np_pop.valid);
    end
  end

  assign idle = func_busy_o == '0 && !gathering &&
      !pc_read_q.valid && !pc_data_q.valid && pc_count == '0 && !p_valid_o[0] &&
      !np_read_q.valid && !np_data_q.valid && np_count == '0;

  `FDL_ASSERT(PcOccupancy,
              int'(pc_free_count) + int'(pc_queued_q) + int'(pc_read_q.valid) == PC_ENTRIES)
  `FDL_ASSERT(NpOccupancy,
              int'(np_free_count) + int'(np_queued_q) + int'(np_read_q.valid) == NP_ENTRIES)
  `FDL_ASSERT(NoLineLeak, idle |-> int'(pay_free_count) == PAY_LINES)
  `FDL_ASSERT(NpReadIsNp, np_data_q.valid |-> np_data_q.qclass == TXQ_NP)
  `FDL_ASSERT(CutIsPurge, pc_data_cut_q |-> pc_data_q.purge)
  `FDL_ASSERT(OneMiscEnqueue, !(pc_wr_grant[2] && np_wr_grant[1]))
  for (genvar path = 0; path < NumPaths; path++) begin : gen_held_check
    `FDL_ASSERT(TakenBounded, taken_q[path] <= TakenW'(4) && stale_taken_q[path] <= taken_q[path])
    `FDL_ASSERT(EnqueueTaken, path_enq[path] |-> taken_q[path] != '0 || path_take[path])
  end

  // TLPs of each function taken at the ports and not yet finished downstream. A function
  // that holds none is not busy, also while it is in reset.
`ifndef SYNTHESIS
  int unsigned held_q[NUM_FUNCTIONS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '{default: 0};
    end else begin
      for (int unsigned func = 0; func < NUM_FUNCTIONS; func++) begin
        int unsigned count;
        count = held_q[func];
        if (dma_wr_hdr_valid_i && dma_wr_hdr_ready_o && int'(dma_wr_hdr_i.func) == int'(func)) begin
          count++;
        end
        if (dma_rd_valid_i && dma_rd_ready_o && int'(dma_rd_i.func) == int'(func)) begin
          count++;
        end
        if (cpl_hdr_valid_i && cpl_hdr_ready_o && int'(cpl_hdr_i.func) == int'(func)) begin
          count++;
        end
        for (int unsigned port = 0; port < NumMisc; port++) begin
          if (misc_valid_i[port] && misc_ready_o[port] &&
              int'(misc_desc_i[port].func) == int'(func)) begin
            count++;
          end
        end
        for (int unsigned port = 0; port < 4; port++) begin
          if (func_done_valid[port] && int'(func_done[port]) == int'(func)) begin
            count--;
          end
        end
        held_q[func] <= count;
      end
    end
  end
`endif

  for (genvar func = 0; func < NUM_FUNCTIONS; func++) begin : gen_held
    `FDL_ASSERT(BusyOnlyWhileHeld, held_q[func] == 0 |-> !func_busy_o[func])
  end

  `FDL_COVER(TwoLinesRead, pay_rd_valid[0] && pay_rd_valid[1])

endmodule
