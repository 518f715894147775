// Input stage of the transmit queues
//
// Every enqueue port is registered on entry, and payload lines are written from their
// register into the payload store as they come. A header moves to a commit register once its
// last line is written and commits its lines as one TLP from there, so the next header can
// gather its lines meanwhile. Single-line TLPs of the other units pass through two slots. A
// registered TLP waits while another register holds an earlier TLP of its function and VC,
// so the queues see each function's TLPs in the order of the ports.
//
// Posted TLPs are counted per VC until their headers are read back. A DMA write header that
// would pass its VC's cap waits at the commit register, and a misc port offering a posted
// TLP of a full VC is not taken, so TLPs that wait for posted credits never take the room
// kept for completions. The message port's completions and the non-posted TLPs of the
// message port and the translation cache are masked at their own counts in the same way.

`include "fdl_assert.svh"

module fdl_tx_input
  import fdl_pkg::txq_desc_t, fdl_pkg::func_vec_t, fdl_pkg::tx_np_tlp_t;
  import fdl_pkg::txq_class_e, fdl_pkg::tlp_class_e;
  import fdl_pkg::LINE_W, fdl_pkg::MAX_TLP_LINES;
  import fdl_pkg::CLASS_P, fdl_pkg::CLASS_NP, fdl_pkg::CLASS_CPL;
  import fdl_pkg::TXQ_P_STRICT, fdl_pkg::TXQ_P_RELAXED, fdl_pkg::TXQ_NP, fdl_pkg::TXQ_CPL;
  import fdl_pkg::tlp_num_lines, fdl_pkg::tlp_has_data, fdl_pkg::tlp_class;
  import fdl_pkg::MISC_CFG, fdl_pkg::MISC_UR, fdl_pkg::MISC_MSG, fdl_pkg::MISC_ATC;
  import fdl_txq_pkg::*;
#(
    localparam int unsigned NumMisc = 4,
    localparam int unsigned PayWriters = 3,
    localparam int unsigned PcWriters = 3,
    localparam int unsigned NpWriters = 2,
    localparam int unsigned PcEntryW = $bits(pc_entry_t),
    localparam int unsigned NpEntryW = $bits(np_entry_t)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // DMA writes: lines first, then the header that commits them
    input  logic                            dma_wr_line_valid_i,
    input  logic       [        LINE_W-1:0] dma_wr_line_i,
    output logic                            dma_wr_line_ready_o,
    input  logic                            dma_wr_hdr_valid_i,
    input  txq_desc_t                       dma_wr_hdr_i,
    output logic                            dma_wr_hdr_ready_o,
    // DMA read requests
    input  logic                            dma_rd_valid_i,
    input  txq_desc_t                       dma_rd_i,
    output logic                            dma_rd_ready_o,
    // Completions from the AXI manager
    input  logic                            cpl_line_valid_i,
    input  logic       [        LINE_W-1:0] cpl_line_i,
    output logic                            cpl_line_ready_o,
    input  logic                            cpl_hdr_valid_i,
    input  txq_desc_t                       cpl_hdr_i,
    output logic                            cpl_hdr_ready_o,
    // Single-line TLPs from the other units
    input  logic       [       NumMisc-1:0] misc_valid_i,
    input  txq_desc_t                       misc_desc_i        [   NumMisc],
    input  logic       [        LINE_W-1:0] misc_line_i        [   NumMisc],
    output logic       [       NumMisc-1:0] misc_ready_o,
    // Payload store writes
    output logic                            pay_wr_valid_o     [PayWriters],
    output logic       [     PAY_BANKS-1:0] pay_wr_avoid_o     [PayWriters],
    output logic       [        LINE_W-1:0] pay_wr_data_o      [PayWriters],
    input  logic                            pay_wr_ready_i     [PayWriters],
    input  logic                            pay_wr_grant_i     [PayWriters],
    input  pay_ptr_t                        pay_wr_ptr_i       [PayWriters],
    // Header store writes, which are also the enqueues
    output logic                            pc_wr_valid_o      [ PcWriters],
    output logic       [      PC_BANKS-1:0] pc_wr_avoid_o      [ PcWriters],
    output logic       [      PcEntryW-1:0] pc_wr_data_o       [ PcWriters],
    input  logic                            pc_wr_ready_i      [ PcWriters],
    input  logic                            pc_wr_grant_i      [ PcWriters],
    output logic       [          FV_W-1:0] pc_enq_fv_o        [ PcWriters],
    output txq_class_e                      pc_enq_class_o     [ PcWriters],
    output logic       [               2:0] pc_enq_lines_o     [ PcWriters],
    output logic                            np_wr_valid_o      [ NpWriters],
    output logic       [      NP_BANKS-1:0] np_wr_avoid_o      [ NpWriters],
    output logic       [      NpEntryW-1:0] np_wr_data_o       [ NpWriters],
    input  logic                            np_wr_ready_i      [ NpWriters],
    input  logic                            np_wr_grant_i      [ NpWriters],
    output logic       [          FV_W-1:0] np_enq_fv_o        [ NpWriters],
    output logic       [               2:0] np_enq_lines_o     [ NpWriters],
    // Posted TLPs read back from the header store, and the DMA write lines held per VC
    input  logic                            posted_done_valid_i,
    input  logic                            posted_done_vc_i,
    input  logic                            posted_done_dma_i,
    input  logic       [               2:0] posted_done_lines_i,
    output logic       [POSTED_COUNT_W-1:0] dma_lines_o        [         2],
    // Misc completions and non-posted TLPs read back, the latter by count (message port,
    // translation cache)
    input  logic                            misc_cpl_done_i,
    input  logic       [               1:0] misc_np_done_i,
    // Functions with a TLP in an input register, and lines gathered for a header
    output func_vec_t                       func_held_o,
    output logic                            gathering_o
);

  localparam int unsigned WrDma = 0;
  localparam int unsigned WrCpl = 1;
  localparam int unsigned WrMisc = 2;
  localparam int unsigned PayBankW = $clog2(PAY_BANKS);
  localparam int unsigned MiscIdxW = $clog2(NumMisc);
  localparam int unsigned LineIdxW = $clog2(MAX_TLP_LINES);
  localparam int unsigned HoldRead = 2;
  localparam int unsigned HoldMisc = 3;
  localparam int unsigned MiscSlots = 2;
  localparam int unsigned HoldCommit = HoldMisc + MiscSlots;
  localparam int unsigned NumHolders = HoldCommit + 2;
  localparam int unsigned NpMsg = 0;
  localparam int unsigned NpAtc = 1;

  // Input registers of the line writers
  logic line_in_valid[2], line_in_ready[2];
  logic [LINE_W-1:0] line_in[2];
  logic line_valid_q[2];
  logic [LINE_W-1:0] line_q[2];
  logic hdr_in_valid[2], hdr_in_ready[2];
  txq_desc_t hdr_in[2];
  logic hdr_valid_q[2];
  txq_desc_t hdr_q[2];
  logic [2:0] hdr_lines_q[2];

  // Lines gathered for the next header of each line writer
  logic [2:0] gathered_q[2];
  pay_ptr_t [MAX_TLP_LINES-1:0] gathered_ptr_q[2];
  logic [PayBankW-1:0] last_bank_q[2];
  logic hdr_move[2], hdr_commit[2];

  // Headers whose lines are all written, waiting to commit
  logic commit_valid_q[2];
  txq_desc_t commit_desc_q[2];
  logic [2:0] commit_lines_q[2];
  pay_ptr_t [MAX_TLP_LINES-1:0] commit_ptr_q[2];

  // Read request register
  logic rd_valid_q;
  txq_desc_t rd_q;

  // Registered TLPs in order: the gathering headers of the two line writers, the read
  // request, the two misc slots and the commit registers of the line writers
  logic [NumHolders-1:0] hold_valid, hold_load, hold_leave;
  txq_desc_t hold_desc[NumHolders];
  logic [FV_W-1:0] hold_fv[NumHolders], load_fv[HoldCommit];
  logic [NumHolders-1:0] older_q[NumHolders];

  // Misc port choice and its two slots, the older one at the head
  logic [NumMisc-1:0] misc_gnt;
  logic [MiscIdxW-1:0] misc_idx;
  logic misc_sel_valid, misc_load;
  logic [MiscSlots-1:0] misc_slot_valid_q;
  txq_desc_t misc_slot_desc_q[MiscSlots];
  logic [MiscIdxW-1:0] misc_slot_port_q[MiscSlots];
  logic [LINE_W-1:0] misc_slot_line_q[MiscSlots];
  logic misc_head_q, misc_tail, misc_older_clear;
  logic misc_q_valid;
  txq_desc_t misc_q_desc;
  logic [MiscIdxW-1:0] misc_q_port;
  logic [LINE_W-1:0] misc_q_line;
  txq_desc_t misc_desc;
  tlp_class_e misc_class;
  logic misc_needs_line, misc_pc_ok, misc_np_ok, misc_accept;
  logic [NumMisc-1:0] misc_request;

  // Posted room per VC
  logic [POSTED_COUNT_W-1:0] dma_lines_q[2];
  logic [$clog2(MISC_POSTED_CAP+1)-1:0] misc_posted_q[2];
  logic [1:0] misc_port_posted[NumMisc], misc_load_posted, misc_loaded_q, misc_full;
  logic commit_room[2];

  // Misc completion and non-posted room
  logic [$clog2(MISC_CPL_CAP+1)-1:0] misc_cpl_q;
  logic [$clog2(MISC_NP_CAP+1)-1:0] misc_np_q[2];
  logic [NumMisc-1:0] misc_port_cpl, misc_port_np;
  logic misc_cpl_loaded_q, misc_cpl_full;
  logic [1:0] misc_np_loaded_q, misc_np_full, misc_load_np;

  // The translation tag plays no part in the key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FV_W-1:0] fv_of(txq_desc_t desc);
    return {desc.func, desc.hdr.vc};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic txq_class_e queue_of(fdl_pkg::tlp_type_e tlp_type, logic relaxed);
    case (tlp_class(
        tlp_type
    ))
      CLASS_NP:  return TXQ_NP;
      CLASS_CPL: return TXQ_CPL;
      default:   return relaxed ? TXQ_P_RELAXED : TXQ_P_STRICT;
    endcase
  endfunction

  // Completions of the configuration and UR ports are counted in the receive buffer's shares
  function automatic logic share_port(int unsigned port);
    return port == MISC_CFG || port == MISC_UR;
  endfunction

  // Line writers: DMA writes and completions
  assign line_in_valid = '{dma_wr_line_valid_i, cpl_line_valid_i};
  assign line_in = '{dma_wr_line_i, cpl_line_i};
  assign hdr_in_valid = '{dma_wr_hdr_valid_i, cpl_hdr_valid_i};
  assign hdr_in = '{dma_wr_hdr_i, cpl_hdr_i};

  for (genvar writer = 0; writer < 2; writer++) begin : gen_line_writer
    logic lines_open, hdr_complete, last_line, commit_free;
    logic [LineIdxW-1:0] line_slot;

    // Input registers, refilled in the cycle they empty. A header is never taken ahead of
    // a line still offered, because the writer counts the TLP as queued once its header is.
    assign line_in_ready[writer] = !line_valid_q[writer] || pay_wr_grant_i[writer];
    assign hdr_in_ready[writer] = (!hdr_valid_q[writer] || hdr_move[writer]) &&
        (!line_in_valid[writer] || line_in_ready[writer]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_valid_q[writer] <= 1'b0;
        hdr_valid_q[writer]  <= 1'b0;
      end else begin
        if (line_in_ready[writer]) begin
          line_valid_q[writer] <= line_in_valid[writer];
        end
        if (hdr_in_ready[writer]) begin
          hdr_valid_q[writer] <= hdr_in_valid[writer];
        end else if (hdr_move[writer]) begin
          hdr_valid_q[writer] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (line_in_ready[writer] && line_in_valid[writer]) begin
        line_q[writer] <= line_in[writer];
      end
      if (hdr_in_ready[writer] && hdr_in_valid[writer]) begin
        hdr_q[writer] <= hdr_in[writer];
        hdr_lines_q[writer] <= tlp_num_lines(hdr_in[writer].hdr);
      end
    end

    // A header moves on with its last line, or later once the commit register is free. A
    // line written while a complete header moves already belongs to the next TLP, which
    // works because a writer hands over the lines of a TLP only after the header of the one
    // before.
    assign commit_free = !commit_valid_q[writer] || hdr_commit[writer];
    assign lines_open = hdr_valid_q[writer] ? gathered_q[writer] < hdr_lines_q[writer] :
        gathered_q[writer] < 3'(MAX_TLP_LINES);
    assign hdr_complete = hdr_valid_q[writer] && gathered_q[writer] == hdr_lines_q[writer];
    assign last_line = hdr_valid_q[writer] && pay_wr_grant_i[writer] &&
        gathered_q[writer] + 1'b1 == hdr_lines_q[writer];
    assign hdr_move[writer] = (hdr_complete || last_line) && commit_free;
    assign pay_wr_valid_o[writer] = line_valid_q[writer] &&
        (lines_open || (hdr_complete && commit_free));

    // Consecutive lines of a TLP go to different banks, and the first line of a TLP may go
    // anywhere
    assign pay_wr_avoid_o[writer] = (gathered_q[writer] != '0 && !hdr_complete) ?
        PAY_BANKS'(1) << last_bank_q[writer] : '0;
    assign pay_wr_data_o[writer] = line_q[writer];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gathered_q[writer]  <= '0;
        last_bank_q[writer] <= '0;
      end else begin
        if (hdr_move[writer]) begin
          gathered_q[writer] <= 3'(pay_wr_grant_i[writer] && hdr_complete);
        end else if (pay_wr_grant_i[writer]) begin
          gathered_q[writer] <= gathered_q[writer] + 1'b1;
        end
        if (pay_wr_grant_i[writer]) begin
          last_bank_q[writer] <= pay_wr_ptr_i[writer][PAY_PTR_W-1-:PayBankW];
        end
      end
    end

    assign line_slot = hdr_complete ? '0 : gathered_q[writer][LineIdxW-1:0];

    always_ff @(posedge clk_i) begin
      if (pay_wr_grant_i[writer]) begin
        gathered_ptr_q[writer][line_slot] <= pay_wr_ptr_i[writer];
      end
    end

    // Commit register
    assign hdr_commit[writer] = pc_wr_grant_i[writer];
    assign pc_wr_valid_o[writer] = commit_valid_q[writer] && older_q[HoldCommit+writer] == '0 &&
        commit_room[writer];
    assign pc_wr_data_o[writer] = pc_entry_t'{
            dma_room: writer == WrDma,
            cpl_share: writer == WrCpl,
            xlat: commit_desc_q[writer].xlat,
            line: commit_ptr_q[writer],
            hdr: commit_desc_q[writer].hdr
        };
    assign pc_wr_avoid_o[writer] = '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        commit_valid_q[writer] <= 1'b0;
      end else if (hdr_move[writer]) begin
        commit_valid_q[writer] <= 1'b1;
      end else if (hdr_commit[writer]) begin
        commit_valid_q[writer] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (hdr_move[writer]) begin
        commit_desc_q[writer]  <= hdr_q[writer];
        commit_lines_q[writer] <= hdr_lines_q[writer];
        // Slots past the TLP's last line hold no pointer and are zeroed
        for (int unsigned line = 0; line < MAX_TLP_LINES; line++) begin
          if (3'(line) >= hdr_lines_q[writer]) begin
            commit_ptr_q[writer][line] <= '0;
          end else if (last_line && line_slot == LineIdxW'(line)) begin
            commit_ptr_q[writer][line] <= pay_wr_ptr_i[writer];
          end else begin
            commit_ptr_q[writer][line] <= gathered_ptr_q[writer][line];
          end
        end
      end
    end

    `FDL_ASSERT(NoLineOverflow, gathered_q[writer] <= 3'(MAX_TLP_LINES))
    `FDL_ASSERT(LinesBeforeHeader,
                hdr_valid_q[writer] |-> gathered_q[writer] <= hdr_lines_q[writer])
    `FDL_ASSERT(CommitHasLines, hdr_commit[writer] |-> commit_valid_q[writer])
    `FDL_COVER(GatherWhileCommitWaits,
               hdr_valid_q[writer] && commit_valid_q[writer] && !hdr_commit[writer])
  end

  assign dma_wr_line_ready_o = line_in_ready[WrDma];
  assign dma_wr_hdr_ready_o = hdr_in_ready[WrDma];
  assign cpl_line_ready_o = line_in_ready[WrCpl];
  assign cpl_hdr_ready_o = hdr_in_ready[WrCpl];

  // Read requests, registered on entry
  assign dma_rd_ready_o = !rd_valid_q || np_wr_grant_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else if (dma_rd_ready_o) begin
      rd_valid_q <= dma_rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dma_rd_ready_o && dma_rd_valid_i) begin
      rd_q <= dma_rd_i;
    end
  end

  // A port offering a posted TLP of a VC whose misc posted count is full is not taken, so
  // no slot ever holds a TLP that can wait for credits without room. A load reaches the
  // count a cycle late to keep the arbiter off the counter's input path, so the check adds
  // the load of the last cycle. Completions without a share and non-posted TLPs are masked
  // the same way, each port's non-posted TLPs at a count of their own.
  always_comb begin
    for (int unsigned vc = 0; vc < 2; vc++) begin
      misc_full[vc] = 32'(misc_posted_q[vc]) + 32'(misc_loaded_q[vc]) >= MISC_POSTED_CAP;
    end
    misc_cpl_full = 32'(misc_cpl_q) + 32'(misc_cpl_loaded_q) >= MISC_CPL_CAP;
    for (int unsigned count = 0; count < 2; count++) begin
      misc_np_full[count] = 32'(misc_np_q[count]) + 32'(misc_np_loaded_q[count]) >= MISC_NP_CAP;
    end
    for (int unsigned port = 0; port < NumMisc; port++) begin
      misc_port_posted[port] = '0;
      if (tlp_class(misc_desc_i[port].hdr.tlp_type) == CLASS_P) begin
        misc_port_posted[port][misc_desc_i[port].hdr.vc] = 1'b1;
      end
      misc_port_cpl[port] = tlp_class(misc_desc_i[port].hdr.tlp_type) == CLASS_CPL &&
          !share_port(port);
      misc_port_np[port] = tlp_class(misc_desc_i[port].hdr.tlp_type) == CLASS_NP;
      misc_request[port] = misc_valid_i[port] && (misc_port_posted[port] & misc_full) == '0 &&
          !(misc_port_cpl[port] && misc_cpl_full);
    end
    misc_request[MISC_MSG] &= !(misc_port_np[MISC_MSG] && misc_np_full[NpMsg]);
    misc_request[MISC_ATC] &= !(misc_port_np[MISC_ATC] && misc_np_full[NpAtc]);
  end

  assign misc_load_np = {
    misc_load && misc_gnt[MISC_ATC] && misc_port_np[MISC_ATC],
    misc_load && misc_gnt[MISC_MSG] && misc_port_np[MISC_MSG]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misc_cpl_q        <= '0;
      misc_cpl_loaded_q <= 1'b0;
      misc_np_q         <= '{default: '0};
      misc_np_loaded_q  <= '0;
    end else begin
      misc_cpl_loaded_q <= misc_load && (misc_gnt & misc_port_cpl) != '0;
      misc_cpl_q <= misc_cpl_q + misc_cpl_loaded_q - misc_cpl_done_i;
      misc_np_loaded_q <= misc_load_np;
      for (int unsigned count = 0; count < 2; count++) begin
        misc_np_q[count] <= misc_np_q[count] + misc_np_loaded_q[count] - misc_np_done_i[count];
      end
    end
  end

  `FDL_ASSERT(MiscCplCapped, 32'(misc_cpl_q) + 32'(misc_cpl_loaded_q) <= MISC_CPL_CAP)
  `FDL_ASSERT(MiscCplReturned, misc_cpl_done_i |-> misc_cpl_q != '0)
  for (genvar count = 0; count < 2; count++) begin : gen_np_room
    `FDL_ASSERT(MiscNpCapped, 32'(misc_np_q[count]) + 32'(misc_np_loaded_q[count]) <= MISC_NP_CAP)
    `FDL_ASSERT(MiscNpReturned, misc_np_done_i[count] |-> misc_np_q[count] != '0)
  end

  // Only the message port and the translation cache send non-posted TLPs
  for (genvar port = 0; port < NumMisc; port++) begin : gen_np_ports
    if (port != MISC_MSG && port != MISC_ATC) begin : gen_no_np
      `FDL_ASSERT(MiscNpPort, misc_valid_i[port] |-> !misc_port_np[port])
    end
  end

  // Misc ports: one TLP a cycle into two slots. A port is taken only while a slot is free at
  // the start of the cycle, so its ready never waits for the store choices of the slot being
  // written out. It does follow the other ports' requests through the round robin. The
  // second slot keeps one TLP a cycle flowing through.
  fdl_rr_arb #(
      .N(NumMisc)
  ) u_misc_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (misc_request),
      .advance_i  (misc_load),
      .gnt_o      (misc_gnt),
      .gnt_idx_o  (misc_idx),
      .gnt_valid_o(misc_sel_valid)
  );

  assign misc_load = misc_sel_valid && !(&misc_slot_valid_q);
  assign misc_tail = misc_head_q ^ misc_slot_valid_q[misc_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misc_slot_valid_q <= '0;
      misc_head_q <= 1'b0;
    end else begin
      if (misc_load) begin
        misc_slot_valid_q[misc_tail] <= 1'b1;
      end
      if (misc_accept) begin
        misc_slot_valid_q[misc_head_q] <= 1'b0;
        misc_head_q <= !misc_head_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (misc_load) begin
      misc_slot_desc_q[misc_tail] <= misc_desc_i[misc_idx];
      misc_slot_line_q[misc_tail] <= misc_line_i[misc_idx];
      misc_slot_port_q[misc_tail] <= misc_idx;
    end
  end

  assign misc_q_valid = misc_slot_valid_q[misc_head_q];
  assign misc_q_desc = misc_slot_desc_q[misc_head_q];
  assign misc_q_line = misc_slot_line_q[misc_head_q];
  assign misc_q_port = misc_slot_port_q[misc_head_q];
  assign misc_older_clear = older_q[HoldMisc+int'(misc_head_q)] == '0;

  `FDL_ASSERT(MiscHeadHeld, misc_slot_valid_q != '0 |-> misc_q_valid)

  assign misc_desc = misc_q_desc;
  assign misc_class = tlp_class(misc_desc.hdr.tlp_type);
  assign misc_needs_line = tlp_has_data(misc_desc.hdr.tlp_type) && misc_class != CLASS_NP;
  assign misc_pc_ok = misc_q_valid && misc_older_clear && misc_class != CLASS_NP &&
      pc_wr_ready_i[WrMisc] && (!misc_needs_line || pay_wr_ready_i[WrMisc]);
  assign misc_np_ok = misc_q_valid && misc_older_clear && misc_class == CLASS_NP &&
      np_wr_ready_i[1];
  assign misc_accept = misc_pc_ok || misc_np_ok;
  assign misc_ready_o = misc_gnt & {NumMisc{misc_load}};

  assign pay_wr_valid_o[WrMisc] = misc_pc_ok && misc_needs_line;
  assign pay_wr_avoid_o[WrMisc] = '0;
  assign pay_wr_data_o[WrMisc] = misc_q_line;
  assign pc_wr_valid_o[WrMisc] = misc_pc_ok;
  assign pc_wr_avoid_o[WrMisc] = '0;
  assign pc_wr_data_o[WrMisc] = pc_entry_t'{
          dma_room: 1'b0,
          cpl_share: misc_class == CLASS_CPL && share_port(32'(misc_q_port)),
          xlat: misc_desc.xlat,
          line: {
            {(MAX_TLP_LINES - 1) {PAY_PTR_W'(0)}},
            misc_needs_line ? pay_wr_ptr_i[WrMisc] : PAY_PTR_W'(0)
          },
          hdr: misc_desc.hdr
      };

  // Non-posted headers: DMA reads and misc requests
  assign np_wr_valid_o = '{rd_valid_q && older_q[HoldRead] == '0, misc_np_ok};
  assign np_wr_avoid_o = '{default: '0};
  assign np_wr_data_o[0] = np_entry_t'{
          dma_room: 1'b1,
          atc_room: 1'b0,
          tlp: tx_np_tlp_t'{xlat: rd_q.xlat, data: 32'h0, hdr: rd_q.hdr}
      };
  assign np_wr_data_o[1] = np_entry_t'{
          dma_room: 1'b0,
          atc_room: 32'(misc_q_port) == MISC_ATC,
          tlp: tx_np_tlp_t'{xlat: misc_desc.xlat, data: misc_q_line[31:0], hdr: misc_desc.hdr}
      };

  // Order between the registers. A registered TLP waits while another register holds an
  // earlier TLP of its function and VC, so the queues take them in the order in which the
  // ports handed them over. TLPs taken in the same cycle are not ordered, except that a
  // misc slot waits for the others, which keeps two enqueues of one queue apart. A header
  // that moves to its commit register takes its own wait bits along, and every bit that
  // waits for it moves to the commit register too.
  assign hold_valid = {
    commit_valid_q[WrCpl],
    commit_valid_q[WrDma],
    misc_slot_valid_q,
    rd_valid_q,
    hdr_valid_q[WrCpl],
    hdr_valid_q[WrDma]
  };
  assign hold_desc = '{
          hdr_q[WrDma],
          hdr_q[WrCpl],
          rd_q,
          misc_slot_desc_q[0],
          misc_slot_desc_q[1],
          commit_desc_q[WrDma],
          commit_desc_q[WrCpl]
      };
  assign hold_fv = '{
          fv_of(hdr_q[WrDma]),
          fv_of(hdr_q[WrCpl]),
          fv_of(rd_q),
          fv_of(misc_slot_desc_q[0]),
          fv_of(misc_slot_desc_q[1]),
          fv_of(commit_desc_q[WrDma]),
          fv_of(commit_desc_q[WrCpl])
      };
  assign hold_leave = {
    hdr_commit[WrCpl],
    hdr_commit[WrDma],
    misc_accept && misc_head_q,
    misc_accept && !misc_head_q,
    np_wr_grant_i[0],
    hdr_move[WrCpl],
    hdr_move[WrDma]
  };
  assign hold_load = {
    hdr_move[WrCpl],
    hdr_move[WrDma],
    misc_load && misc_tail,
    misc_load && !misc_tail,
    dma_rd_valid_i && dma_rd_ready_o,
    hdr_in_valid[WrCpl] && hdr_in_ready[WrCpl],
    hdr_in_valid[WrDma] && hdr_in_ready[WrDma]
  };
  assign load_fv = '{
          fv_of(dma_wr_hdr_i),
          fv_of(cpl_hdr_i),
          fv_of(dma_rd_i),
          fv_of(misc_desc_i[misc_idx]),
          fv_of(misc_desc_i[misc_idx])
      };

  // Wait bits into the next cycle: registers that leave are dropped, and a header moving
  // to its commit register is waited for there
  function automatic logic [NumHolders-1:0] carry(logic [NumHolders-1:0] bits,
                                                  logic [NumHolders-1:0] leave);
    logic [NumHolders-1:0] result;
    result = bits & ~leave;
    for (int unsigned writer = 0; writer < 2; writer++) begin
      if (bits[writer] && leave[writer]) begin
        result[HoldCommit+writer] = 1'b1;
      end
    end
    return result;
  endfunction

  // A misc TLP is compared with the other registers once per misc port, beside the port
  // arbiter, and the grant only selects the result. The misc ports come late in the cycle,
  // so comparing after the port mux missed the clock.
  logic [NumHolders-1:0] misc_match[NumMisc], misc_with[NumMisc];
  logic [NumHolders-1:0] misc_earlier, misc_together;

  always_comb begin
    misc_earlier  = '0;
    misc_together = '0;
    for (int unsigned port = 0; port < NumMisc; port++) begin
      for (int unsigned other = 0; other < NumHolders; other++) begin
        misc_match[port][other] = hold_valid[other] && hold_fv[other] == fv_of(misc_desc_i[port]);
        misc_with[port][other] = other < HoldMisc && hold_load[other] &&
            load_fv[other] == fv_of(misc_desc_i[port]);
      end
      misc_earlier |= {NumHolders{misc_gnt[port]}} & misc_match[port];
      misc_together |= {NumHolders{misc_gnt[port]}} & misc_with[port];
    end
  end

  for (genvar holder = 0; holder < NumHolders; holder++) begin : gen_order
    logic [NumHolders-1:0] loaded, older_d;

    // A commit register takes the wait bits of the header moving in
    if (holder >= HoldCommit) begin : gen_commit_load
      assign loaded = carry(older_q[holder-HoldCommit], hold_leave);
    end else begin : gen_port_load
      logic [NumHolders-1:0] match, taken_together;

      for (genvar other = 0; other < NumHolders; other++) begin : gen_other
        if (other == holder) begin : gen_self
          assign match[other] = 1'b0;
          assign taken_together[other] = 1'b0;
        end else if (holder >= HoldMisc) begin : gen_misc
          assign match[other] = misc_earlier[other];
          assign taken_together[other] = misc_together[other];
        end else begin : gen_pair
          assign match[other] = hold_valid[other] && hold_fv[other] == load_fv[holder];
          assign taken_together[other] = 1'b0;
        end
      end

      assign loaded = carry(match, hold_leave) | taken_together;
    end

    assign older_d = hold_load[holder] ? loaded : hold_leave[holder] ? '0 : carry(
        older_q[holder], hold_leave
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        older_q[holder] <= '0;
      end else begin
        older_q[holder] <= older_d;
      end
    end

    `FDL_ASSERT(OlderIsHeld, (older_q[holder] & ~hold_valid) == '0)
    `FDL_ASSERT(EmptyWaitsForNone, !hold_valid[holder] |-> older_q[holder] == '0)
    if (holder == HoldRead || holder >= HoldCommit) begin : gen_enqueue
      `FDL_ASSERT(CommitInOrder, hold_leave[holder] |-> older_q[holder] == '0)
      `FDL_ASSERT(MiscCommitsApart,
                  hold_leave[holder] && misc_accept |-> hold_fv[holder] != fv_of(misc_desc))
    end
    `FDL_COVER(WaitedForEarlier, hold_valid[holder] && older_q[holder] != '0)
  end

  // Enqueue requests
  assign pc_enq_fv_o = '{
          fv_of(commit_desc_q[WrDma]),
          fv_of(commit_desc_q[WrCpl]),
          fv_of(misc_desc)
      };
  assign pc_enq_class_o = '{
          queue_of(commit_desc_q[WrDma].hdr.tlp_type, commit_desc_q[WrDma].hdr.ro),
          TXQ_CPL,
          queue_of(misc_desc.hdr.tlp_type, misc_desc.hdr.ro)
      };
  assign pc_enq_lines_o = '{
          commit_lines_q[WrDma],
          commit_lines_q[WrCpl],
          tlp_num_lines(misc_desc.hdr)
      };
  assign np_enq_fv_o = '{fv_of(rd_q), fv_of(misc_desc)};
  assign np_enq_lines_o = '{tlp_num_lines(rd_q.hdr), tlp_num_lines(misc_desc.hdr)};

  // Posted room per VC. DMA write lines count from the commit and misc posted TLPs from
  // the cycle after their slot load, both until the header is read back.
  assign commit_room[WrCpl] = 1'b1;
  assign commit_room[WrDma] = 32'(dma_lines_q[commit_desc_q[WrDma].hdr.vc]) +
      32'(commit_lines_q[WrDma]) <= DMA_POSTED_CAP &&
      32'(dma_lines_q[0]) + 32'(dma_lines_q[1]) + 32'(commit_lines_q[WrDma]) <=
      DMA_POSTED_TOTAL_CAP;

  // Posted misc load by VC
  always_comb begin
    misc_load_posted = '0;
    for (int unsigned port = 0; port < NumMisc; port++) begin
      misc_load_posted |= {2{misc_load && misc_gnt[port]}} & misc_port_posted[port];
    end
  end

  for (genvar vc = 0; vc < 2; vc++) begin : gen_posted_room
    logic dma_in, dma_out, misc_in, misc_out;

    assign dma_in   = pc_wr_grant_i[WrDma] && commit_desc_q[WrDma].hdr.vc == 1'(vc);
    assign dma_out  = posted_done_valid_i && posted_done_dma_i && posted_done_vc_i == 1'(vc);
    assign misc_in  = misc_loaded_q[vc];
    assign misc_out = posted_done_valid_i && !posted_done_dma_i && posted_done_vc_i == 1'(vc);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dma_lines_q[vc]   <= '0;
        misc_posted_q[vc] <= '0;
        misc_loaded_q[vc] <= 1'b0;
      end else begin
        misc_loaded_q[vc] <= misc_load_posted[vc];
        dma_lines_q[vc] <= dma_lines_q[vc] +
            (dma_in ? POSTED_COUNT_W'(commit_lines_q[WrDma]) : '0) -
            (dma_out ? POSTED_COUNT_W'(posted_done_lines_i) : '0);
        misc_posted_q[vc] <= misc_posted_q[vc] + misc_in - misc_out;
      end
    end

    assign dma_lines_o[vc] = dma_lines_q[vc];

    `FDL_ASSERT(DmaLinesCapped, 32'(dma_lines_q[vc]) <= DMA_POSTED_CAP)
    `FDL_ASSERT(DmaLinesReturned,
                dma_out |-> dma_lines_q[vc] >= POSTED_COUNT_W'(posted_done_lines_i))
    `FDL_ASSERT(MiscPostedCapped,
                32'(misc_posted_q[vc]) + 32'(misc_loaded_q[vc]) <= MISC_POSTED_CAP)
    `FDL_ASSERT(MiscPostedReturned, misc_out |-> misc_posted_q[vc] != '0)
  end

  `FDL_ASSERT(DmaLinesTotalCapped,
              32'(dma_lines_q[0]) + 32'(dma_lines_q[1]) <= DMA_POSTED_TOTAL_CAP)

  // Posted TLPs leave the completions their room
  logic [31:0] posted_held;

  assign posted_held = 32'(dma_lines_q[0]) + 32'(dma_lines_q[1]) + 32'(misc_posted_q[0]) +
      32'(misc_posted_q[1]) + 32'(misc_loaded_q[0]) + 32'(misc_loaded_q[1]);

  `FDL_ASSERT(PostedLeavesCplHeaders, posted_held + CPL_SHARE_UNITS + MISC_CPL_CAP <= PC_ENTRIES)
  `FDL_ASSERT(PostedLeavesCplLines, posted_held + CPL_SHARE_UNITS + MISC_CPL_CAP <= PAY_LINES)
  `FDL_COVER(DmaCommitAtCap, commit_valid_q[WrDma] && !commit_room[WrDma])

  // A TLP waiting in an input register belongs to its function
  always_comb begin
    func_held_o = '0;
    for (int unsigned holder = 0; holder < NumHolders; holder++) begin
      if (hold_valid[holder]) begin
        func_held_o[hold_desc[holder].func] = 1'b1;
      end
    end
  end

  assign gathering_o = gathered_q[WrDma] != '0 || gathered_q[WrCpl] != '0;

  // Input classes and header sizes
  `FDL_ASSERT(DmaWriteIsPosted, dma_wr_hdr_valid_i |-> tlp_class(dma_wr_hdr_i.hdr.tlp_type
                                ) == CLASS_P)
  `FDL_ASSERT(DmaReadIsNonPosted, dma_rd_valid_i |-> tlp_class(dma_rd_i.hdr.tlp_type) == CLASS_NP)
  `FDL_ASSERT(CplIsCompletion, cpl_hdr_valid_i |-> tlp_class(cpl_hdr_i.hdr.tlp_type) == CLASS_CPL)
  `FDL_ASSERT(MiscHasClass, misc_q_valid |-> misc_class != fdl_pkg::CLASS_NONE)
  `FDL_ASSERT(MiscOneLine, misc_q_valid |-> tlp_num_lines(misc_desc.hdr) <= 3'd1)
  `FDL_ASSERT(DmaWriteIsMemWrite,
              dma_wr_hdr_valid_i |-> dma_wr_hdr_i.hdr.tlp_type == fdl_pkg::TLP_MWR)
  `FDL_ASSERT(DmaReadNoData, dma_rd_valid_i |-> !tlp_has_data(dma_rd_i.hdr.tlp_type))
  `FDL_ASSERT(LinesOfHeader, dma_wr_hdr_valid_i |-> tlp_num_lines(dma_wr_hdr_i.hdr) != '0)

  // Handshakes: inputs held while waiting
  `FDL_ASSERT(DmaWrHdrHeld,
              dma_wr_hdr_valid_i && !dma_wr_hdr_ready_o |=> dma_wr_hdr_valid_i && $stable
              (dma_wr_hdr_i))
  `FDL_ASSERT(DmaRdHeld, dma_rd_valid_i && !dma_rd_ready_o |=> dma_rd_valid_i && $stable(dma_rd_i))
  `FDL_ASSERT(MiscOneReady, $onehot0(misc_ready_o))
  `FDL_COVER(AllWritersAtOnce,
             pay_wr_grant_i[WrDma] && pay_wr_grant_i[WrCpl] && pay_wr_grant_i[WrMisc])

endmodule
