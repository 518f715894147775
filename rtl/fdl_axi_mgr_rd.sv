// AXI manager read channels for inbound memory reads.
// Each accepted read takes a slot with room for two lines of completion data,
// waits until every earlier posted TLP of its VC has retired, and goes out on
// AR with the slot as its ARID. Read data is stored by slot and beat. Once the
// last beat is in, the completion goes to the transmit queues one line a cycle,
// with its header offered from the first line on. At a link down the output
// stage drops every completion none of whose lines or header the queues have
// taken, and gives its share units back.

`include "fdl_assert.svh"

module fdl_axi_mgr_rd #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS,
    parameter int unsigned READ_SLOTS    = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    rd_valid_i,
    input  fdl_rx_pkg::mgr_rd_req_t rd_i,
    output logic                    rd_ready_o,

    input logic [fdl_pkg::NUM_VCS-1:0][fdl_pkg::TICKET_W-1:0] p_retired_i,
    input logic [   NUM_FUNCTIONS-1:0]                        func_in_reset_i,
    input logic                                               link_down_i,

    output logic [  fdl_pkg::AXI_ID_W-1:0] m_axi_arid_o,
    output logic [fdl_pkg::AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [                    7:0] m_axi_arlen_o,
    output logic [                    2:0] m_axi_arsize_o,
    output logic [                    1:0] m_axi_arburst_o,
    output logic                           m_axi_arlock_o,
    output logic [                    3:0] m_axi_arcache_o,
    output logic [                    2:0] m_axi_arprot_o,
    output logic [                    3:0] m_axi_arqos_o,
    output logic [fdl_pkg::AXI_USER_W-1:0] m_axi_aruser_o,
    output logic                           m_axi_arvalid_o,
    input  logic                           m_axi_arready_i,
    input  logic [  fdl_pkg::AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [fdl_pkg::AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [                    1:0] m_axi_rresp_i,
    input  logic                           m_axi_rlast_i,
    input  logic                           m_axi_rvalid_i,

    // Completions to the transmit queues
    output logic                                     cpl_line_valid_o,
    output logic               [fdl_pkg::LINE_W-1:0] cpl_line_o,
    input  logic                                     cpl_line_ready_i,
    output logic                                     cpl_hdr_valid_o,
    output fdl_pkg::txq_desc_t                       cpl_hdr_o,
    input  logic                                     cpl_hdr_ready_i,

    // Completion share units of a read that ends without a completion
    output logic                       rd_units_back_o,
    output logic [fdl_pkg::FUNC_W-1:0] rd_units_back_func_o,
    output logic [                1:0] rd_units_back_units_o,

    output logic [NUM_FUNCTIONS-1:0] func_busy_o
);

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  localparam int unsigned SlotW = $clog2(READ_SLOTS);
  localparam int unsigned SlotCountW = $clog2(READ_SLOTS + 1);
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  // The transmit queues take a completion header only as the one before it
  // commits, two cycles after that one's last line. A run of one-line
  // completions therefore keeps four headers waiting against three lines, and
  // with three header entries the emit would stall every fourth cycle.
  localparam int unsigned HdrDepth = 4;
  localparam int unsigned HdrCountW = $clog2(HdrDepth + 1);
  localparam int unsigned BusyW = SlotW + 1;

  typedef enum logic [1:0] {
    READ_OK    = 2'd0,
    READ_ABORT = 2'd1,
    READ_UNSUP = 2'd2
  } read_status_e;

  // Request fields kept for the completion
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [15:0]         req_id;
    logic [GEN_W-1:0]    gen;
    logic                vc;
    logic                ro;
    logic [LEN_W-1:0]    len_dw;
    logic [3:0]          first_be;
    logic [3:0]          last_be;
    logic [DW_IDX_W-1:0] start_dw;
    logic [FUNC_W-1:0]   func;
  } slot_req_t;

  // Header FIFO entry, with what a drop at link down needs
  typedef struct packed {
    txq_desc_t  desc;
    logic [1:0] lines;
    logic [1:0] share_units;
  } stage_hdr_t;

  typedef struct packed {
    logic [SlotW-1:0]      slot;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic                  vc;
    logic [TICKET_W-1:0]   ticket;
    logic [FUNC_W-1:0]     func;
  } issue_t;

  // The function is not part of the rebuilt request
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tlp_hdr_t request_of(slot_req_t req);
    tlp_hdr_t  hdr;
    info_mem_t mem;
    mem = '0;
    mem.addr_dw[DW_IDX_W-1:0] = req.start_dw;
    hdr = '0;
    hdr.tlp_type = TLP_MRD;
    hdr.len_dw = req.len_dw;
    hdr.vc = req.vc;
    hdr.ro = req.ro;
    hdr.gen = req.gen;
    hdr.req_id = req.req_id;
    hdr.tag = req.tag;
    hdr.first_be = req.first_be;
    hdr.last_be = req.last_be;
    hdr.info = mem;
    return hdr;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Slot allocation

  logic free_empty;
  logic [SlotW-1:0] free_slot;
  logic [SlotCountW-1:0] unused_free_count;
  logic free_push;
  logic [SlotW-1:0] free_push_slot;
  logic accept;
  slot_req_t req_in;
  issue_t issue_in;
  info_mem_t rd_mem;

  assign rd_ready_o = !free_empty;
  assign accept = rd_valid_i && rd_ready_o;
  assign rd_mem = info_mem_t'(rd_i.hdr.info);

  // The address type has no meaning on the AXI side
  logic unused_addr_type;
  assign unused_addr_type = ^rd_mem.at;

  fdl_rx_free_list #(
      .DEPTH(READ_SLOTS)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (free_push),
      .push_index_i(free_push_slot),
      .pop_i       (accept),
      .pop_index_o (free_slot),
      .empty_o     (free_empty),
      .count_o     (unused_free_count)
  );

  assign req_in.tag = rd_i.hdr.tag;
  assign req_in.req_id = rd_i.hdr.req_id;
  assign req_in.gen = rd_i.hdr.gen;
  assign req_in.vc = rd_i.hdr.vc;
  assign req_in.ro = rd_i.hdr.ro;
  assign req_in.len_dw = rd_i.hdr.len_dw;
  assign req_in.first_be = rd_i.hdr.first_be;
  assign req_in.last_be = rd_i.hdr.last_be;
  assign req_in.start_dw = rd_mem.addr_dw[DW_IDX_W-1:0];
  assign req_in.func = rd_i.func;

  assign issue_in.slot = free_slot;
  assign issue_in.addr = {rd_mem.addr_dw[61:DW_IDX_W], (DW_IDX_W + 2)'(0)};
  assign issue_in.len = 8'(read_lines(rd_i.hdr)) - 8'd1;
  assign issue_in.vc = rd_i.hdr.vc;
  assign issue_in.ticket = rd_i.ticket;
  assign issue_in.func = rd_i.func;

  slot_req_t slot_req_q[READ_SLOTS];
  logic [1:0] slot_units_q[READ_SLOTS];

  // A read offered while its function is in reset, and still waiting for a
  // slot when the reset ends, is answered UR all the same. Likewise a read
  // offered during a link down belongs to the old session and is never
  // answered, even when it gets its slot after the link is up again.
  logic offer_reset_q;
  logic offer_down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_reset_q <= 1'b0;
      offer_down_q  <= 1'b0;
    end else if (accept) begin
      offer_reset_q <= 1'b0;
      offer_down_q  <= 1'b0;
    end else begin
      if (rd_valid_i && func_in_reset_i[rd_i.func]) begin
        offer_reset_q <= 1'b1;
      end
      if (rd_valid_i && link_down_i) begin
        offer_down_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      slot_req_q[free_slot]   <= req_in;
      slot_units_q[free_slot] <= rd_i.unit_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue in order, after the posted TLPs ahead have retired

  issue_t issue_head;
  logic issue_valid;
  logic issue_pop;
  logic issue_room;
  logic [SlotCountW-1:0] unused_issue_count;
  logic [TICKET_W-1:0] ticket_gap;
  logic ticket_ok;
  logic issue_skip;
  logic ar_free;
  logic ar_load;
  logic skip_done;
  logic r_done;

  logic [READ_SLOTS-1:0] slot_valid_q, slot_stale_q, slot_reset_q;

  fdl_fifo #(
      .WIDTH($bits(issue_t)),
      .DEPTH(READ_SLOTS)
  ) u_issue_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept),
      .in_ready_o (issue_room),
      .in_data_i  (issue_in),
      .out_valid_o(issue_valid),
      .out_ready_i(issue_pop),
      .out_data_o (issue_head),
      .count_o    (unused_issue_count)
  );

  // Retired count at or past the ticket, modulo the ticket width
  assign ticket_gap = p_retired_i[issue_head.vc] - issue_head.ticket;
  assign ticket_ok = !ticket_gap[TICKET_W-1];

  // Stale or reset reads skip AR and go straight to the completion stage
  assign issue_skip = slot_stale_q[issue_head.slot] || slot_reset_q[issue_head.slot] || link_down_i
      || func_in_reset_i[issue_head.func];
  assign ar_free = !m_axi_arvalid_o || m_axi_arready_i;
  assign ar_load = issue_valid && !issue_skip && ticket_ok && ar_free;
  assign skip_done = issue_valid && issue_skip && !r_done;
  assign issue_pop = ar_load || skip_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_arvalid_o <= 1'b0;
    end else if (ar_free) begin
      m_axi_arvalid_o <= ar_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      m_axi_arid_o   <= AXI_ID_W'(issue_head.slot);
      m_axi_araddr_o <= issue_head.addr;
      m_axi_arlen_o  <= issue_head.len;
      m_axi_aruser_o <= AXI_USER_W'(issue_head.func);
    end
  end

  assign m_axi_arsize_o  = AXI_SIZE_FULL;
  assign m_axi_arburst_o = AXI_BURST_INCR;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = 4'b0000;
  assign m_axi_arprot_o  = 3'b000;
  assign m_axi_arqos_o   = 4'b0000;

  // ---------------------------------------------------------------------------
  // Read data, registered and then written by slot and beat

  logic r_valid_q;
  logic [SlotW-1:0] r_slot_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic r_last_q;
  logic [READ_SLOTS-1:0] slot_beat_q;
  read_status_e slot_status_q[READ_SLOTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i) begin
      r_slot_q <= m_axi_rid_i[SlotW-1:0];
      r_data_q <= m_axi_rdata_i;
      r_resp_q <= m_axi_rresp_i;
      r_last_q <= m_axi_rlast_i;
    end
  end

  assign r_done = r_valid_q && r_last_q;

  // ---------------------------------------------------------------------------
  // Completion stage

  logic [SlotW-1:0] fifo_slot;
  logic fifo_valid;
  logic fifo_pop;
  logic [SlotW-1:0] done_slot;
  logic done_valid;
  logic done_pop;
  logic [2:0] done_lines;
  logic done_room;
  logic [SlotCountW-1:0] unused_done_count;

  fdl_fifo #(
      .WIDTH(SlotW),
      .DEPTH(READ_SLOTS)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (r_done || skip_done),
      .in_ready_o (done_room),
      .in_data_i  (r_done ? r_slot_q : issue_head.slot),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_slot),
      .count_o    (unused_done_count)
  );

  // The slot being completed sits in a register, with its line count, to keep
  // the FIFO read and the slot lookup apart from the emit and free decisions
  assign fifo_pop = fifo_valid && (!done_valid || done_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid <= 1'b0;
    end else if (!done_valid || done_pop) begin
      done_valid <= fifo_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      done_slot  <= fifo_slot;
      done_lines <= read_lines(request_of(slot_req_q[fifo_slot]));
    end
  end

  // The done register keeps its own copy of the slot's stale, reset and status bits, updated
  // like the slot's, so that the pop decision never looks a slot up by the done slot. That
  // lookup ran into the done FIFO's count and missed the clock.
  logic done_stale_q;
  logic done_reset_q;
  read_status_e done_status_q;
  logic [FUNC_W-1:0] done_func_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_stale_q  <= 1'b0;
      done_reset_q  <= 1'b0;
      done_status_q <= READ_OK;
      done_func_q   <= '0;
    end else if (fifo_pop) begin
      done_stale_q  <= slot_stale_q[fifo_slot] || link_down_i;
      done_reset_q  <= slot_reset_q[fifo_slot] || func_in_reset_i[slot_req_q[fifo_slot].func];
      done_status_q <= slot_status_q[fifo_slot];
      done_func_q   <= slot_req_q[fifo_slot].func;
    end else begin
      done_stale_q <= done_stale_q || link_down_i;
      done_reset_q <= done_reset_q || func_in_reset_i[done_func_q];
    end
  end

  logic line_q;
  slot_req_t cur_req;
  tlp_hdr_t cur_request;
  logic cur_first;
  logic cur_last;
  logic cur_stale;
  logic cur_with_data;
  cpl_status_e cur_status;
  logic with_data_now;
  cpl_status_e status_now;
  logic with_data_q;
  cpl_status_e status_q;
  logic line_space;
  logic hdr_space;
  logic emit;
  logic emit_line;
  logic emit_hdr;
  logic emit_line_q;
  logic emit_hdr_q;
  logic emit_first_q;
  logic emit_after_empty_q;
  logic empty_since_q;
  stage_hdr_t emit_hdr_word_q;
  stage_hdr_t stage_hdr;
  logic [LINE_W-1:0] read_line;
  logic line_room;
  logic hdr_room;
  logic [OutCountW-1:0] line_count;
  logic [HdrCountW-1:0] hdr_count;
  logic stale_pop;
  logic hdr_discard;

  assign cur_req = slot_req_q[done_slot];
  assign cur_request = request_of(cur_req);
  assign cur_first = !line_q;

  // No completion starts from the first cycle of a link down. One whose first
  // line has moved into the output stage moves in whole, and the stage decides
  // whether it goes out.
  assign cur_stale = (done_stale_q || link_down_i) && cur_first;

  assign with_data_now = !done_reset_q && done_status_q == READ_OK;

  always_comb begin
    status_now = CPL_SC;
    if (done_reset_q || done_status_q == READ_UNSUP) begin
      status_now = CPL_UR;
    end else if (done_status_q == READ_ABORT) begin
      status_now = CPL_CA;
    end
  end

  // Status is taken at the first line so that a reset arriving mid-way cannot
  // strand lines already sent
  assign cur_with_data = cur_first ? with_data_now : with_data_q;
  assign cur_status = cur_first ? status_now : status_q;

  always_ff @(posedge clk_i) begin
    if (emit && cur_first) begin
      with_data_q <= with_data_now;
      status_q    <= status_now;
    end
  end

  // One line a cycle, and the header goes out beside the first line. The
  // output stage holds back the first line of a completion that follows one
  // without data (see there).
  assign cur_last = !cur_with_data || (3'(line_q) + 3'd1 == done_lines);
  assign line_space = (32'(line_count) + 32'(emit_line_q)) < OutDepth;
  assign hdr_space = (32'(hdr_count) + 32'(emit_hdr_q)) < HdrDepth;
  assign emit = done_valid && !cur_stale && (!cur_with_data || line_space)
      && (!cur_first || hdr_space);
  assign emit_line = emit && cur_with_data;
  assign emit_hdr = emit && cur_first;
  assign stale_pop = done_valid && cur_stale && !hdr_discard;
  assign done_pop = stale_pop || (emit && cur_last);
  assign free_push = done_pop;
  assign free_push_slot = done_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q             <= 1'b0;
      emit_line_q        <= 1'b0;
      emit_hdr_q         <= 1'b0;
      emit_first_q       <= 1'b0;
      emit_after_empty_q <= 1'b0;
      empty_since_q      <= 1'b0;
    end else begin
      emit_line_q <= emit_line;
      emit_hdr_q <= emit_hdr;
      emit_first_q <= cur_first;
      emit_after_empty_q <= empty_since_q;
      if (emit_hdr) begin
        empty_since_q <= !cur_with_data;
      end
      if (done_pop) begin
        line_q <= 1'b0;
      end else if (emit) begin
        line_q <= 1'b1;
      end
    end
  end

  // A stale read, or a completion that the output stage drops, leaves without
  // its completion, so its share units go back to the receive buffer. They are
  // the units of the completion it would have made.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_units_back_o <= 1'b0;
    end else begin
      rd_units_back_o <= stale_pop || hdr_discard;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_discard) begin
      rd_units_back_func_o  <= stage_hdr.desc.func;
      rd_units_back_units_o <= stage_hdr.share_units;
    end else begin
      rd_units_back_func_o  <= cur_req.func;
      rd_units_back_units_o <= slot_units_q[done_slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_hdr) begin
      emit_hdr_word_q <= '{
          desc: '{
              xlat: '0,
              func: cur_req.func,
              hdr: cpl_header(cur_request, cur_req.func, cur_status, cur_with_data)
          },
          lines: cur_with_data ? 2'(done_lines) : 2'd0,
          share_units: slot_units_q[done_slot]
      };
    end
  end

  // Read data is written and read by slot and line in separate ports, so a
  // line can leave in every cycle that a beat arrives
  fdl_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(2 * READ_SLOTS)
  ) u_data_ram (
      .clk_i  (clk_i),
      .we_i   (r_valid_q),
      .waddr_i({r_slot_q, slot_beat_q[r_slot_q]}),
      .wdata_i(r_data_q),
      .re_i   (emit_line),
      .raddr_i({done_slot, line_q}),
      .rdata_o(read_line)
  );

  // ---------------------------------------------------------------------------
  // Output stage

  logic line_valid;
  logic line_first;
  logic line_after_empty;
  logic hdr_valid;
  logic down_q;
  logic signed [2:0] lead_q;
  logic signed [2:0] lead_d;
  logic head_begun;
  logic line_offer;
  logic line_owned;
  logic hdr_offer;
  logic line_take;
  logic hdr_take;
  logic line_discard;
  logic line_pop;
  logic hdr_pop;
  logic [2:0] begun_lines;
  logic [2:0] stage_lines;
  logic [2:0] stage_hdrs;
  logic [2:0] line_keep_q;
  logic [2:0] line_drop_q;
  logic hdr_keep_q;
  logic [2:0] hdr_drop_q;
  logic unused_first_ready;
  logic unused_first_valid;
  logic [1:0] unused_first_count;

  fdl_fifo #(
      .WIDTH(LINE_W),
      .DEPTH(OutDepth)
  ) u_line_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (emit_line_q),
      .in_ready_o (line_room),
      .in_data_i  (read_line),
      .out_valid_o(line_valid),
      .out_ready_i(line_pop),
      .out_data_o (cpl_line_o),
      .count_o    (line_count)
  );

  // First-line marks beside the lines, with a registered head for the offer. A
  // first line also notes whether a completion without data went out since the
  // last one with data.
  fdl_fifo #(
      .WIDTH(2),
      .DEPTH(OutDepth),
      .REGISTERED_HEAD(1'b1)
  ) u_first_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (emit_line_q),
      .in_ready_o (unused_first_ready),
      .in_data_i  ({emit_after_empty_q, emit_first_q}),
      .out_valid_o(unused_first_valid),
      .out_ready_i(line_pop),
      .out_data_o ({line_after_empty, line_first}),
      .count_o    (unused_first_count)
  );

  fdl_fifo #(
      .WIDTH($bits(stage_hdr_t)),
      .DEPTH(HdrDepth)
  ) u_hdr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (emit_hdr_q),
      .in_ready_o (hdr_room),
      .in_data_i  (emit_hdr_word_q),
      .out_valid_o(hdr_valid),
      .out_ready_i(hdr_pop),
      .out_data_o (stage_hdr),
      .count_o    (hdr_count)
  );

  assign cpl_hdr_o = stage_hdr.desc;

  // The stage decides from a registered link down, so that link_down_i stays off
  // the offer. Whatever the queues take in the first cycle of a link down counts
  // as begun, and they drop it themselves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_q <= 1'b0;
    end else begin
      down_q <= link_down_i;
    end
  end

  // Lines taken less the lines of the headers taken. Above zero the head has
  // begun, and below zero that many lines belong to a header already taken.
  always_comb begin
    lead_d = lead_q;
    if (line_take) begin
      lead_d = lead_d + 3'sd1;
    end
    if (hdr_take) begin
      lead_d = lead_d - signed'({1'b0, stage_hdr.lines});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= '0;
    end else begin
      lead_q <= lead_d;
    end
  end

  assign head_begun = !lead_q[2] && lead_q != '0;

  // Offer and discard. After a link down the begun entries go first, the
  // dropped ones leave behind them, and new ones follow as usual.
  assign hdr_offer = hdr_keep_q || (hdr_drop_q == '0 && (!down_q || head_begun));
  assign line_offer = line_keep_q != '0
      || (line_drop_q == '0 && (!down_q || !line_first || lead_q[2]));
  // A first line that follows a completion without data (a UR or CA answer)
  // waits until every header ahead of its own has been taken. The transmit
  // queues count a line taken while their header register holds a complete
  // header to the next header they take, which would be the one without data.
  assign line_owned = !line_first || !line_after_empty || lead_q[2]
      || (lead_q == '0 && hdr_valid && stage_hdr.lines != '0);
  assign cpl_hdr_valid_o = hdr_valid && hdr_offer;
  assign cpl_line_valid_o = line_valid && line_offer && line_owned;
  assign hdr_take = cpl_hdr_valid_o && cpl_hdr_ready_i;
  assign line_take = cpl_line_valid_o && cpl_line_ready_i;
  assign hdr_discard = hdr_valid && !hdr_keep_q && hdr_drop_q != '0;
  assign line_discard = line_valid && line_keep_q == '0 && line_drop_q != '0;
  assign hdr_pop = hdr_take || hdr_discard;
  assign line_pop = line_take || line_discard;

  // What the stage holds after this cycle, with the second line that the done
  // register still has to move in
  always_comb begin
    begun_lines = '0;
    if (lead_q[2]) begin
      begun_lines = unsigned'(-lead_q);
    end else if (head_begun) begin
      begun_lines = 3'(stage_hdr.lines) - unsigned'(lead_q);
    end
  end

  assign stage_lines = 3'(line_count) + 3'(emit_line_q) + 3'(line_q) - 3'(line_pop);
  assign stage_hdrs  = hdr_count + 3'(emit_hdr_q) - 3'(hdr_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_keep_q  <= 1'b0;
      hdr_drop_q  <= '0;
      line_keep_q <= '0;
      line_drop_q <= '0;
    end else if (down_q) begin
      hdr_keep_q  <= head_begun && !hdr_take;
      hdr_drop_q  <= stage_hdrs - 3'(head_begun && !hdr_take);
      line_keep_q <= begun_lines - 3'(line_take);
      line_drop_q <= stage_lines - (begun_lines - 3'(line_take));
    end else begin
      if (hdr_take) begin
        hdr_keep_q <= 1'b0;
      end
      if (hdr_discard) begin
        hdr_drop_q <= hdr_drop_q - 3'd1;
      end
      if (line_take && line_keep_q != '0) begin
        line_keep_q <= line_keep_q - 3'd1;
      end
      if (line_discard) begin
        line_drop_q <= line_drop_q - 3'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot state

  for (genvar s = 0; s < READ_SLOTS; s++) begin : gen_slot
    logic alloc_here;
    logic free_here;
    logic beat_here;
    assign alloc_here = accept && free_slot == SlotW'(s);
    assign free_here  = free_push && free_push_slot == SlotW'(s);
    assign beat_here  = r_valid_q && r_slot_q == SlotW'(s);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[s]  <= 1'b0;
        slot_stale_q[s]  <= 1'b0;
        slot_reset_q[s]  <= 1'b0;
        slot_beat_q[s]   <= 1'b0;
        slot_status_q[s] <= READ_OK;
      end else if (alloc_here) begin
        slot_valid_q[s]  <= 1'b1;
        slot_stale_q[s]  <= link_down_i || offer_down_q;
        slot_reset_q[s]  <= func_in_reset_i[rd_i.func] || offer_reset_q;
        slot_beat_q[s]   <= 1'b0;
        slot_status_q[s] <= READ_OK;
      end else if (free_here) begin
        slot_valid_q[s] <= 1'b0;
      end else if (slot_valid_q[s]) begin
        if (link_down_i) begin
          slot_stale_q[s] <= 1'b1;
        end
        if (func_in_reset_i[slot_req_q[s].func]) begin
          slot_reset_q[s] <= 1'b1;
        end
        if (beat_here) begin
          slot_beat_q[s] <= r_last_q ? 1'b0 : 1'b1;
          if (slot_status_q[s] == READ_OK && r_resp_q == AXI_RESP_SLVERR) begin
            slot_status_q[s] <= READ_ABORT;
          end else if (slot_status_q[s] == READ_OK && r_resp_q == AXI_RESP_DECERR) begin
            slot_status_q[s] <= READ_UNSUP;
          end
        end
      end
    end

    `FDL_ASSERT(BeatForLiveSlot, beat_here |-> slot_valid_q[s])
  end

  // Reads held per function, from acceptance until the slot is free. The
  // release is counted a cycle after the slot is freed to keep the slot read
  // off the counters, so a function reads busy one cycle longer.
  logic release_valid_q;
  logic [FUNC_W-1:0] release_func_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_func_q  <= '0;
    end else begin
      release_valid_q <= free_push;
      release_func_q  <= cur_req.func;
    end
  end

  logic [FUNC_W-1:0] busy_inc_func[1];
  logic [FUNC_W-1:0] busy_dec_func[1];

  assign busy_inc_func[0] = rd_i.func;
  assign busy_dec_func[0] = release_func_q;

  fdl_busy_count #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .COUNT_W      (BusyW)
  ) u_busy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(accept),
      .inc_func_i (busy_inc_func),
      .dec_valid_i(release_valid_q),
      .dec_func_i (busy_dec_func),
      .busy_o     (func_busy_o)
  );

  `FDL_ASSERT(IssueNeverFull, accept |-> issue_room)
  `FDL_ASSERT(DoneNeverFull, (r_done || skip_done) |-> done_room)
  `FDL_ASSERT(LineHasRoom, emit_line_q |-> line_room)
  `FDL_ASSERT(HdrHasRoom, emit_hdr_q |-> hdr_room)
  `FDL_ASSERT(
      DoneCopyMatches,
      done_valid |-> done_stale_q == slot_stale_q[done_slot] && done_reset_q == slot_reset_q[done_slot] && done_status_q == slot_status_q[done_slot] && done_func_q == cur_req.func)
  `FDL_ASSERT(AtMostTwoLines, done_valid |-> done_lines inside {3'd1, 3'd2})
  `FDL_ASSERT(ArHeld, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                      ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_aruser_o}))
  // An offer that a link down meets may be withdrawn in the next cycle
  `FDL_ASSERT(LineHeld,
              cpl_line_valid_o && !cpl_line_ready_i && !link_down_i |=> cpl_line_valid_o && $stable
              (cpl_line_o))
  `FDL_ASSERT(HdrHeld,
              cpl_hdr_valid_o && !cpl_hdr_ready_i && !link_down_i |=> cpl_hdr_valid_o && $stable
              (cpl_hdr_o))

  // After a link down the stage hands over only completions that had begun: a
  // header once one of its lines was taken, and a line that is not the first of
  // its completion unless its header was taken
  `FDL_ASSERT(OnlyBegunHeaderAfterDown, cpl_hdr_valid_o && (down_q || hdr_keep_q) |-> head_begun)
  `FDL_ASSERT(OnlyBegunLineAfterDown,
              cpl_line_valid_o && (down_q || line_keep_q != '0) |-> !line_first || lead_q[2])
  `FDL_ASSERT(FirstMarkBesideLine, unused_first_valid == line_valid)
  `FDL_ASSERT(NoStartAtDecision, down_q |-> !(emit && cur_first) && !emit_hdr_q)
  `FDL_ASSERT(LeadInRange, lead_q >= -3'sd2 && lead_q <= 3'sd2)
  `FDL_ASSERT(BegunHeadWaits,
              head_begun |-> hdr_valid && lead_q <= signed'({1'b0, stage_hdr.lines}))
  `FDL_ASSERT(
      KeepWithinStage,
      down_q |-> 32'(begun_lines) >= 32'(line_take) && stage_lines >= begun_lines - 3'(line_take))
  `FDL_ASSERT(
      DropsWithinStage,
      32'(hdr_drop_q) + 32'(hdr_keep_q) <= 32'(hdr_count) + 32'(emit_hdr_q) && 32'(line_drop_q) + 32'(line_keep_q) <= 32'(line_count) + 32'(emit_line_q) + 32'(line_q))
  `FDL_ASSERT(RidInRange, m_axi_rvalid_i |-> 32'(m_axi_rid_i) < READ_SLOTS)
  `FDL_ASSERT(BeatWithinRead, r_valid_q |-> !slot_beat_q[r_slot_q] || r_last_q)
  `FDL_ASSERT_KNOWN(ArValidKnown, m_axi_arvalid_o)
  `FDL_ASSERT_KNOWN(CplValidKnown, {cpl_line_valid_o, cpl_hdr_valid_o})
  `FDL_COVER(ReadWaitsForPosted, issue_valid && !issue_skip && !ticket_ok)
  `FDL_COVER(ReadSkipped, skip_done)
  `FDL_COVER(OfferWaitsThroughReset, offer_reset_q && accept && !func_in_reset_i[rd_i.func])
  `FDL_COVER(OfferWaitsThroughLinkDown, offer_down_q && accept && !link_down_i)
  `FDL_COVER(ArHeldAtLinkDown, m_axi_arvalid_o && !m_axi_arready_i && link_down_i)
  `FDL_COVER(LineAndHeaderTogether, emit_line && emit_hdr && cur_last)
  `FDL_ASSERT(UnitsOfTheRead, accept |-> rd_i.unit_count == cpl_units(
                              cpl_header(rd_i.hdr, rd_i.func, CPL_SC, 1'b1)))
  `FDL_COVER(UnitsBackForStaleRead, rd_units_back_o)
  `FDL_COVER(UnbegunDropped, hdr_discard)
  `FDL_COVER(BegunKeptAtDown, down_q && head_begun)
  `FDL_COVER(StaleReadWaitsForDrop, done_valid && cur_stale && hdr_discard)
  `FDL_COVER(SecondLineDropped, line_discard && !line_first)

endmodule
