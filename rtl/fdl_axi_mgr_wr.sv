// AXI manager write channels for inbound memory writes.
// A write's header becomes one AW burst of whole lines and its lines become W
// beats with strobes from the byte enables. Every function and VC has its own
// AWID, and a list per AWID maps each write response back to the retirement
// slot that the receive buffer gave the write.
//
// A write whose function is in reset at any cycle between its offer and the
// presentation of its AW is dropped: its AW never goes out, its beats are taken
// and discarded in their turn on W, and its retirement slot finishes when it
// leaves the head of the AW queue. A write whose AW is already presented goes
// out whole, since AXI does not let AWVALID fall before AWREADY.

`include "fdl_assert.svh"

module fdl_axi_mgr_wr #(
    parameter int unsigned NUM_FUNCTIONS = fdl_pkg::NUM_FUNCTIONS
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                     wr_valid_i,
    input  fdl_rx_pkg::mgr_wr_beat_t wr_i,
    output logic                     wr_ready_o,

    input logic [NUM_FUNCTIONS-1:0] func_in_reset_i,

    output logic [  fdl_pkg::AXI_ID_W-1:0] m_axi_awid_o,
    output logic [fdl_pkg::AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [                    7:0] m_axi_awlen_o,
    output logic [                    2:0] m_axi_awsize_o,
    output logic [                    1:0] m_axi_awburst_o,
    output logic                           m_axi_awlock_o,
    output logic [                    3:0] m_axi_awcache_o,
    output logic [                    2:0] m_axi_awprot_o,
    output logic [                    3:0] m_axi_awqos_o,
    output logic [fdl_pkg::AXI_USER_W-1:0] m_axi_awuser_o,
    output logic                           m_axi_awvalid_o,
    input  logic                           m_axi_awready_i,
    output logic [fdl_pkg::AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [fdl_pkg::AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                           m_axi_wlast_o,
    output logic                           m_axi_wvalid_o,
    input  logic                           m_axi_wready_i,
    input  logic [  fdl_pkg::AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [                    1:0] m_axi_bresp_i,
    input  logic                           m_axi_bvalid_i,

    output fdl_rx_pkg::mgr_retire_t                     retire_o,
    output fdl_pkg::err_event_t                         err_o,
    output logic                    [NUM_FUNCTIONS-1:0] func_busy_o
);

  import fdl_pkg::*;
  import fdl_rx_pkg::*;

  localparam int unsigned WriteIdW = 1 + FUNC_W;
  localparam int unsigned NumWriteIds = 1 << WriteIdW;
  localparam int unsigned IdCountW = RETIRE_W + 1;
  localparam int unsigned BusyW = RETIRE_W + 2;
  localparam int unsigned AwDepth = 4;
  localparam int unsigned AwPtrW = $clog2(AwDepth);
  localparam int unsigned AwCountW = $clog2(AwDepth + 1);
  // Writes whose AW has left but whose beats have not all left W. Each has a
  // beat in the three-entry W FIFO, or is the one write whose beats are still
  // arriving and whose earlier beats have all gone, so three is the most.
  localparam int unsigned FateDepth = 4;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic                  vc;
    logic [FUNC_W-1:0]     func;
    logic [RETIRE_W-1:0]   slot;
  } aw_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_entry_t;

  // Byte strobes of one line of a write. Only the length, byte enables and
  // start DW are read, so unused header bits are waived.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AXI_STRB_W-1:0] beat_strobe(tlp_hdr_t hdr, logic [1:0] beat_index);
    info_mem_t mem;
    logic [LEN_W:0] first_dw;
    logic [LEN_W:0] last_dw;
    logic [LEN_W:0] dw;
    logic [3:0] enables;
    logic [AXI_STRB_W-1:0] strobe;
    mem = info_mem_t'(hdr.info);
    first_dw = (LEN_W + 1)'(mem.addr_dw[DW_IDX_W-1:0]);
    last_dw = first_dw + (LEN_W + 1)'(hdr.len_dw) - 1'b1;
    strobe = '0;
    for (int unsigned i = 0; i < LINE_DW; i++) begin
      dw = {(LEN_W + 1 - DW_IDX_W - 2)'(0), beat_index, DW_IDX_W'(i)};
      enables = 4'h0;
      if (dw >= first_dw && dw <= last_dw) begin
        if (dw == first_dw) begin
          enables = hdr.first_be;
        end else if (dw == last_dw) begin
          enables = hdr.last_be;
        end else begin
          enables = 4'hF;
        end
      end
      strobe[4*i+:4] = enables;
    end
    return strobe;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Accept beats

  aw_entry_t aw_in, aw_head;
  w_entry_t w_in, w_head;
  logic aw_room, w_room;
  logic aw_valid;
  logic w_valid;
  logic w_pop;
  logic accept;
  logic [1:0] beat_q;
  logic [1:0] beat;
  logic [1:0] unused_w_count;
  info_mem_t wr_mem;

  assign wr_ready_o = aw_room && w_room;
  assign accept = wr_valid_i && wr_ready_o;
  assign beat = wr_i.sop ? 2'd0 : beat_q;
  assign wr_mem = info_mem_t'(wr_i.hdr.info);

  // The address type has no meaning on the AXI side
  logic unused_addr_type;
  assign unused_addr_type = ^wr_mem.at;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (accept) begin
      beat_q <= wr_i.eop ? 2'd0 : beat + 2'd1;
    end
  end

  assign aw_in.addr = {wr_mem.addr_dw[61:DW_IDX_W], (DW_IDX_W + 2)'(0)};
  assign aw_in.len  = 8'(tlp_num_lines(wr_i.hdr)) - 8'd1;
  assign aw_in.vc   = wr_i.hdr.vc;
  assign aw_in.func = wr_i.func;
  assign aw_in.slot = wr_i.retire_slot;
  assign w_in.data  = wr_i.data;
  assign w_in.strb  = beat_strobe(wr_i.hdr, beat);
  assign w_in.last  = wr_i.eop;

  fdl_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(3)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept),
      .in_ready_o (w_room),
      .in_data_i  (w_in),
      .out_valid_o(w_valid),
      .out_ready_i(w_pop),
      .out_data_o (w_head),
      .count_o    (unused_w_count)
  );

  // ---------------------------------------------------------------------------
  // AW queue. Each entry keeps a drop mark, set when the write is accepted for a
  // function in reset, or in any later cycle that finds its function in reset
  // before its AW is presented. An offer waiting at the input keeps a mark of
  // its own, so that a reset that begins and ends while the write waits for
  // room still drops it.

  aw_entry_t aw_q[AwDepth];
  logic [AwDepth-1:0] aw_drop_q;
  logic [AwPtrW-1:0] aw_wr_ptr_q, aw_rd_ptr_q;
  logic [AwCountW-1:0] aw_count_q;
  logic aw_push;
  logic aw_pop;
  logic aw_fire;
  logic aw_skip;
  logic aw_presented_q;
  logic head_drop;
  logic offer_reset_q;
  logic drop_in;
  logic b_fire;

  assign aw_room  = aw_count_q != AwCountW'(AwDepth);
  assign aw_valid = aw_count_q != '0;
  assign aw_head  = aw_q[aw_rd_ptr_q];
  assign aw_push  = accept && wr_i.sop;
  assign drop_in  = func_in_reset_i[wr_i.func] || offer_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_reset_q <= 1'b0;
    end else if (accept) begin
      offer_reset_q <= 1'b0;
    end else if (wr_valid_i && wr_i.sop && func_in_reset_i[wr_i.func]) begin
      offer_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wr_ptr_q <= '0;
      aw_rd_ptr_q <= '0;
      aw_count_q  <= '0;
    end else begin
      aw_wr_ptr_q <= aw_wr_ptr_q + AwPtrW'(aw_push);
      aw_rd_ptr_q <= aw_rd_ptr_q + AwPtrW'(aw_pop);
      aw_count_q  <= aw_count_q + AwCountW'(aw_push) - AwCountW'(aw_pop);
    end
  end

  for (genvar i = 0; i < AwDepth; i++) begin : gen_aw_entry
    logic here;
    logic live;
    logic presented;
    logic [AwPtrW-1:0] place;
    assign here = aw_push && aw_wr_ptr_q == AwPtrW'(i);
    assign place = AwPtrW'(i) - aw_rd_ptr_q;
    assign live = 32'(place) < 32'(aw_count_q);
    assign presented = m_axi_awvalid_o && aw_rd_ptr_q == AwPtrW'(i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aw_drop_q[i] <= 1'b0;
      end else if (here) begin
        aw_drop_q[i] <= drop_in;
      end else if (live && !presented && func_in_reset_i[aw_q[i].func]) begin
        aw_drop_q[i] <= 1'b1;
      end
    end

    // An entry is read only while the count says it is valid
    always_ff @(posedge clk_i) begin
      if (here) begin
        aw_q[i] <= aw_in;
      end
    end
  end

  // A presented AW stays presented. Any other head whose function is in reset
  // now, or was since the write was offered, leaves without going out, and
  // takes the retirement report in a cycle without a write response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_presented_q <= 1'b0;
    end else begin
      aw_presented_q <= m_axi_awvalid_o && !m_axi_awready_i;
    end
  end

  assign head_drop = !aw_presented_q && (aw_drop_q[aw_rd_ptr_q] || func_in_reset_i[aw_head.func]);
  assign aw_skip = aw_valid && head_drop && !b_fire;
  assign aw_pop = aw_fire || aw_skip;

  // ---------------------------------------------------------------------------
  // AW and W channels; a write's data follows its address by at least a cycle

  logic w_last_fire;
  logic fate_valid;
  logic fate_drop;
  logic fate_room;
  logic fate_pop;
  logic w_discard;
  logic [$clog2(FateDepth+1)-1:0] unused_fate_count;

  assign m_axi_awvalid_o = aw_valid && !head_drop;
  assign m_axi_awid_o = AXI_ID_W'({aw_head.vc, aw_head.func});
  assign m_axi_awaddr_o = aw_head.addr;
  assign m_axi_awlen_o = aw_head.len;
  assign m_axi_awsize_o = AXI_SIZE_FULL;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = 4'b0000;
  assign m_axi_awprot_o = 3'b000;
  assign m_axi_awqos_o = 4'b0000;
  assign m_axi_awuser_o = AXI_USER_W'(aw_head.func);
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;

  // The fate of every write whose AW has left, in order: sent on AW, so its
  // beats go out on W, or dropped, so its beats are taken and discarded
  fdl_fifo #(
      .WIDTH(1),
      .DEPTH(FateDepth)
  ) u_fate_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_pop),
      .in_ready_o (fate_room),
      .in_data_i  (aw_skip),
      .out_valid_o(fate_valid),
      .out_ready_i(fate_pop),
      .out_data_o (fate_drop),
      .count_o    (unused_fate_count)
  );

  assign m_axi_wvalid_o = w_valid && fate_valid && !fate_drop;
  assign m_axi_wdata_o = w_head.data;
  assign m_axi_wstrb_o = w_head.strb;
  assign m_axi_wlast_o = w_head.last;
  assign w_last_fire = m_axi_wvalid_o && m_axi_wready_i && m_axi_wlast_o;
  assign w_discard = w_valid && fate_valid && fate_drop;
  assign w_pop = (m_axi_wvalid_o && m_axi_wready_i) || w_discard;
  assign fate_pop = w_last_fire || (w_discard && w_head.last);

  // ---------------------------------------------------------------------------
  // Outstanding writes per AWID, oldest first

  logic [WriteIdW-1:0] aw_wid;
  logic [WriteIdW-1:0] b_wid;
  logic [RETIRE_W-1:0] head_slot_q[NumWriteIds];
  logic [RETIRE_W-1:0] tail_slot_q[NumWriteIds];
  logic [RETIRE_W-1:0] next_slot_q[NumWriteIds];
  logic link_valid_q;
  logic [RETIRE_W:0] link_addr_q;
  logic [RETIRE_W-1:0] link_data_q;
  logic [RETIRE_W:0] b_link_addr;
  logic [RETIRE_W-1:0] b_link;
  logic [IdCountW-1:0] id_count_q[NumWriteIds];
  logic [RETIRE_W-1:0] b_slot;
  logic [RETIRE_W-1:0] b_next_slot;
  logic aw_joins_empty;

  assign aw_wid = {aw_head.vc, aw_head.func};
  // B is registered on entry and handled a cycle later, to keep the list
  // update off the input ports
  logic b_valid_q;
  logic [WriteIdW-1:0] b_wid_q;
  logic [1:0] b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_wid_q   <= '0;
      b_resp_q  <= AXI_RESP_OKAY;
    end else begin
      b_valid_q <= m_axi_bvalid_i;
      if (m_axi_bvalid_i) begin
        b_wid_q  <= m_axi_bid_i[WriteIdW-1:0];
        b_resp_q <= m_axi_bresp_i;
      end
    end
  end

  assign b_wid = b_wid_q;
  assign b_fire = b_valid_q;
  assign b_slot = head_slot_q[b_wid];

  // The list's only entry leaves as the new one joins, so the new one is next.
  assign b_next_slot = (aw_fire && aw_wid == b_wid && id_count_q[b_wid] == IdCountW'(1)) ?
      aw_head.slot : b_link;
  assign aw_joins_empty = (id_count_q[aw_wid] == IdCountW'(b_fire && b_wid == aw_wid));

  for (genvar i = 0; i < NumWriteIds; i++) begin : gen_write_id
    logic aw_here;
    logic b_here;
    assign aw_here = aw_fire && aw_wid == WriteIdW'(i);
    assign b_here  = b_fire && b_wid == WriteIdW'(i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        id_count_q[i] <= '0;
      end else if (aw_here && !b_here) begin
        id_count_q[i] <= id_count_q[i] + 1'b1;
      end else if (b_here && !aw_here) begin
        id_count_q[i] <= id_count_q[i] - 1'b1;
      end
    end

    // List pointers are read only while the count says they are valid.
    always_ff @(posedge clk_i) begin
      if (aw_here && aw_joins_empty) begin
        head_slot_q[i] <= aw_head.slot;
      end else if (b_here) begin
        head_slot_q[i] <= b_next_slot;
      end
      if (aw_here) begin
        tail_slot_q[i] <= aw_head.slot;
      end
    end

    `FDL_ASSERT(ResponseExpected, b_here |-> id_count_q[i] != '0)
  end

  // A link reaches the table a cycle after its AW, from registers, which
  // keeps the AW handshake off the table's write decoders. A lookup in that
  // cycle takes the registered link.
  assign b_link_addr = {b_wid[WriteIdW-1], b_slot};
  assign b_link = (link_valid_q && link_addr_q == b_link_addr) ? link_data_q
      : next_slot_q[b_link_addr];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= aw_fire && !aw_joins_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    link_addr_q <= {aw_head.vc, tail_slot_q[aw_wid]};
    link_data_q <= aw_head.slot;
    if (link_valid_q) begin
      next_slot_q[link_addr_q] <= link_data_q;
    end
  end

  // Retirement and error reports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_o <= '0;
      err_o    <= '0;
    end else begin
      retire_o.valid <= b_fire || aw_skip;
      if (b_fire) begin
        retire_o.vc    <= b_wid[WriteIdW-1];
        retire_o.slot  <= b_slot;
      end else begin
        retire_o.vc    <= aw_head.vc;
        retire_o.slot  <= aw_head.slot;
      end
      err_o          <= '0;
      if (b_fire && b_resp_q != AXI_RESP_OKAY) begin
        err_o.valid         <= 1'b1;
        err_o.func_known    <= 1'b1;
        err_o.func          <= b_wid[FUNC_W-1:0];
        err_o.code          <= ERR_AXI_MGR_RESP;
        err_o.hdr.tlp_type  <= TLP_MWR;
        err_o.hdr.vc        <= b_wid[WriteIdW-1];
      end
    end
  end

  // Writes held per function, from acceptance to response, or until a dropped
  // write leaves the AW queue
  logic [FUNC_W-1:0] busy_inc_func[1];
  logic [FUNC_W-1:0] busy_dec_func[1];

  assign busy_inc_func[0] = wr_i.func;
  assign busy_dec_func[0] = b_fire ? b_wid[FUNC_W-1:0] : aw_head.func;

  fdl_busy_count #(
      .NUM_FUNCTIONS(NUM_FUNCTIONS),
      .COUNT_W      (BusyW)
  ) u_busy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inc_valid_i(accept && wr_i.sop),
      .inc_func_i (busy_inc_func),
      .dec_valid_i(b_fire || aw_skip),
      .dec_func_i (busy_dec_func),
      .busy_o     (func_busy_o)
  );

  `FDL_ASSERT(AwHeld, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                      ({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awuser_o}))
  `FDL_ASSERT(WHeld, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                     ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}))
  `FDL_ASSERT(BidInRange, m_axi_bvalid_i |-> m_axi_bid_i[AXI_ID_W-1:WriteIdW] == '0)
  `FDL_ASSERT(FirstBeatStartsWrite, accept && beat_q == 2'd0 |-> wr_i.sop)
  `FDL_ASSERT(LastBeatMatchesLength, accept && wr_i.eop |-> beat == 2'(tlp_num_lines(wr_i.hdr
                                     ) - 3'd1))
  `FDL_ASSERT(FateHasRoom, aw_pop |-> fate_room)
  // Nothing of a function in reset goes out except the rest of a write whose AW
  // was presented before the reset began: no new AW, and W beats only for a
  // write whose AW went out
  `FDL_ASSERT(NoNewAwInReset,
              m_axi_awvalid_o && !aw_presented_q |-> !func_in_reset_i[aw_head.func])
  `FDL_ASSERT(PresentedAwStays, aw_presented_q |-> m_axi_awvalid_o)
  `FDL_ASSERT(WOnlyAfterAw, m_axi_wvalid_o |-> fate_valid && !fate_drop)
  `FDL_ASSERT_KNOWN(AwValidKnown, m_axi_awvalid_o)
  `FDL_ASSERT_KNOWN(WValidKnown, m_axi_wvalid_o)
  `FDL_COVER(WriteResponseError, b_fire && b_resp_q != AXI_RESP_OKAY)
  `FDL_COVER(SameIdResponseAndAddress, b_fire && aw_fire && b_wid == aw_wid)
  `FDL_COVER(PresentedWriteInReset, aw_presented_q && func_in_reset_i[aw_head.func])
  `FDL_COVER(WriteDropped, aw_skip)
  `FDL_COVER(BeatDiscarded, w_discard)
  `FDL_COVER(OfferWaitsThroughReset, offer_reset_q && accept)

endmodule
