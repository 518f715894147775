// Completion tracker: every allocated tag answered exactly once on R, in AXI ID order
//
// We allocate tags on two ARIDs, answer them with good, UR or no completions in any
// order, purge some, reset functions and take the link down, all at random. Each chunk
// gets a position in its ARID's order, and a good completion carries that position in
// its data, so R must return the positions of every ARID in order, each exactly once.

module fdl_cpl_tracker_fv
  import fdl_pkg::*;
  import fdl_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input logic       alloc_i,
    input logic       alloc_id_i,
    input logic [1:0] alloc_func_i,
    input logic       alloc_two_beats_i,
    input logic       alloc_last_i,
    input logic       alloc_failed_i,
    input logic       alloc_vc_i,

    // Completions, purges and posted retirement
    input logic       cpl_start_i,
    input logic [2:0] cpl_tag_i,
    input logic       cpl_ur_i,
    input logic       cpl_beat_i,
    input logic [1:0] cpl_ticket_ahead_i,
    input logic [1:0] retire_i,
    input logic       purge_i,
    input logic [2:0] purge_tag_i,

    // Resets, link and R
    input logic [3:0] func_in_reset_i,
    input logic       link_down_i,
    input logic       rready_i
);

  localparam int unsigned NumTags = 8;
  localparam int unsigned NumFunctions = 4;
  localparam int unsigned NumIds = 2;
  localparam int unsigned PosW = 4;

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // DUT
  logic tag_valid;
  logic [TAG_W-1:0] tag;
  logic [GEN_W-1:0] tag_gen;
  logic tag_alloc;
  dma_tag_req_t tag_req;
  logic cpl_valid;
  rx_cpl_beat_t cpl;
  logic [NUM_VCS-1:0][TICKET_W-1:0] p_retired_q;
  logic np_purge_valid;
  logic [TAG_W-1:0] np_purge_tag;
  func_vec_t func_in_reset;
  cto_code_t [NumFunctions-1:0] cto_code;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast, rvalid;
  err_event_t err;
  func_vec_t  func_busy;

  assign func_in_reset = func_vec_t'(func_in_reset_i);
  assign cto_code = '0;

  // Harness view of each tag's current allocation
  typedef struct packed {
    logic             id;
    logic [1:0]       func;
    logic [1:0]       beats;
    logic             last;
    logic             vc;
    logic [GEN_W-1:0] gen;
    logic [PosW-1:0]  pos;
  } alloc_t;

  alloc_t alloc_q[NumTags];
  logic [NumTags-1:0] sendable_q;
  logic [NumTags-1:0] good_sent_q;

  // Expected R order per ARID
  logic [PosW-1:0] alloc_pos_q[NumIds];
  logic [PosW-1:0] r_pos_q[NumIds];
  logic [1:0] exp_beats_q[NumIds][2**PosW];
  logic exp_last_q[NumIds][2**PosW];
  logic [1:0] r_beat_q[NumIds];

  // Allocation request
  always_comb begin
    tag_alloc = alloc_i && tag_valid;
    tag_req = '0;
    tag_req.arid = AXI_ID_W'(alloc_id_i);
    tag_req.func = FUNC_W'(alloc_func_i);
    tag_req.len_dw = alloc_two_beats_i ? READ_LEN_W'(64) : READ_LEN_W'(32);
    tag_req.beats_m1 = BEAT_CNT_W'(alloc_two_beats_i);
    tag_req.last = alloc_last_i;
    tag_req.failed = alloc_failed_i;
  end

  // The bridge stops splitting reads of a function in reset and while the link is down,
  // and keeps fewer chunks open per ARID than the position counter wraps at
  always_comb begin
    if (alloc_i) begin
      assume (!func_in_reset_i[alloc_func_i]);
      assume (!link_down_i);
      assume (4'(alloc_pos_q[alloc_id_i] - r_pos_q[alloc_id_i]) < 4'd12);
    end
  end

  // Completion sender, one TLP at a time with gaps between beats
  logic sending_q;
  logic [2:0] send_tag_q;
  logic send_beat_q;
  logic send_ur_q;
  logic [TICKET_W-1:0] send_ticket_q;
  logic [2:0] send_tag;
  logic send_beat, send_ur, send_fire, send_end;
  logic [TICKET_W-1:0] send_ticket;
  alloc_t send_info;

  assign send_tag = sending_q ? send_tag_q : cpl_tag_i;
  assign send_beat = sending_q ? send_beat_q : 1'b0;
  assign send_ur = sending_q ? send_ur_q : cpl_ur_i;
  assign send_info = alloc_q[send_tag];
  assign send_ticket = sending_q ? send_ticket_q :
      p_retired_q[send_info.vc] + TICKET_W'(cpl_ticket_ahead_i);
  assign send_fire = sending_q ? cpl_beat_i : cpl_start_i;
  assign send_end = send_fire && (send_ur || send_beat == (send_info.beats == 2'd2));

  always_comb begin
    if (cpl_start_i && !sending_q) begin
      assume (sendable_q[cpl_tag_i]);
    end
  end

  always_comb begin
    cpl_valid = send_fire;
    cpl = '0;
    cpl.p_ticket = send_ticket;
    cpl.beat.hdr.tlp_type = send_ur ? TLP_CPL : TLP_CPLD;
    cpl.beat.hdr.len_dw = (send_info.beats == 2'd2) ? LEN_W'(64) : LEN_W'(32);
    cpl.beat.hdr.vc = send_info.vc;
    cpl.beat.hdr.gen = send_info.gen;
    cpl.beat.hdr.req_id = 16'(send_info.func);
    cpl.beat.hdr.tag = TAG_W'(send_tag);
    cpl.beat.hdr.info = 64'(send_ur ? CPL_UR : CPL_SC);
    cpl.beat.sop = !send_beat;
    cpl.beat.eop = send_end;
    cpl.beat.data_valid = !send_ur;
    cpl.beat.data = LINE_W'({send_info.id, send_info.pos, send_beat});
  end

  // Purges only of requests that never left, so they get no completion
  always_comb begin
    np_purge_valid = purge_i;
    np_purge_tag   = TAG_W'(purge_tag_i);
    if (purge_i) begin
      assume (sendable_q[purge_tag_i]);
      assume (!(send_fire && send_tag == purge_tag_i));
      assume (!(sending_q && send_tag_q == purge_tag_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '{default: '0};
      sendable_q <= '0;
      good_sent_q <= '0;
      alloc_pos_q <= '{default: '0};
      exp_beats_q <= '{default: '0};
      exp_last_q <= '{default: '0};
      sending_q <= 1'b0;
      send_tag_q <= '0;
      send_beat_q <= 1'b0;
      send_ur_q <= 1'b0;
      send_ticket_q <= '0;
      p_retired_q <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        p_retired_q[vc] <= p_retired_q[vc] + TICKET_W'(retire_i[vc]);
      end
      if (send_fire) begin
        sending_q <= !send_end;
        send_tag_q <= send_tag;
        send_beat_q <= 1'b1;
        send_ur_q <= send_ur;
        send_ticket_q <= send_ticket;
        if (!sending_q) begin
          sendable_q[send_tag]  <= 1'b0;
          good_sent_q[send_tag] <= !send_ur;
        end
      end
      if (purge_i) begin
        sendable_q[purge_tag_i] <= 1'b0;
      end
      if (tag_alloc) begin
        alloc_q[tag[2:0]] <= '{
            id: alloc_id_i,
            func: alloc_func_i,
            beats: alloc_two_beats_i ? 2'd2 : 2'd1,
            last: alloc_last_i,
            vc: alloc_vc_i,
            gen: tag_gen,
            pos: alloc_pos_q[alloc_id_i]
        };
        sendable_q[tag[2:0]] <= !alloc_failed_i;
        good_sent_q[tag[2:0]] <= 1'b0;
        alloc_pos_q[alloc_id_i] <= alloc_pos_q[alloc_id_i] + 1'b1;
        exp_beats_q[alloc_id_i][alloc_pos_q[alloc_id_i]] <= alloc_two_beats_i ? 2'd2 : 2'd1;
        exp_last_q[alloc_id_i][alloc_pos_q[alloc_id_i]] <= alloc_last_i;
      end
    end
  end

  // R checks
  logic r_fire;
  logic r_id;
  logic [PosW-1:0] r_pos;
  logic [1:0] r_beats;
  logic r_chunk_end;
  logic [PosW-1:0] data_pos;
  logic data_id;
  logic data_beat;

  assign r_fire = rvalid && rready_i;
  assign r_id = rid[0];
  assign r_pos = r_pos_q[r_id];
  assign r_beats = exp_beats_q[r_id][r_pos];
  assign r_chunk_end = (r_beat_q[r_id] + 2'd1) == r_beats;
  assign {data_id, data_pos, data_beat} = rdata[PosW+1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_pos_q  <= '{default: '0};
      r_beat_q <= '{default: '0};
    end else if (r_fire) begin
      r_beat_q[r_id] <= r_chunk_end ? 2'd0 : r_beat_q[r_id] + 2'd1;
      if (r_chunk_end) begin
        r_pos_q[r_id] <= r_pos + 1'b1;
      end
    end
  end

  // Find the tag of the chunk at the head of an ARID, for the data check
  logic head_good;
  always_comb begin
    head_good = 1'b0;
    for (int index = 0; index < NumTags; index++) begin
      if (alloc_q[index].id == r_id && alloc_q[index].pos == r_pos && good_sent_q[index]) begin
        head_good = 1'b1;
      end
    end
  end

  // Handshake hold
  logic rvalid_hold_q;
  logic [AXI_ID_W-1:0] rid_q;
  logic rlast_q;
  logic [1:0] rresp_q;
  logic [PosW+1:0] rtag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_hold_q <= 1'b0;
      rid_q <= '0;
      rlast_q <= 1'b0;
      rresp_q <= '0;
      rtag_q <= '0;
    end else begin
      rvalid_hold_q <= rvalid && !rready_i;
      rid_q <= rid;
      rlast_q <= rlast;
      rresp_q <= rresp;
      rtag_q <= rdata[PosW+1:0];
    end
  end

  always_comb begin
    if (!init_q) begin
      assert (!tag_valid || int'(tag) < NumTags);
      if (rvalid_hold_q) begin
        assert (rvalid && rid == rid_q && rlast == rlast_q && rresp == rresp_q);
        assert (rresp != AXI_RESP_OKAY || rdata[PosW+1:0] == rtag_q);
      end
      if (rvalid) begin
        // Only ARIDs in use, and only while a chunk of that ARID is open
        assert (rid < AXI_ID_W'(NumIds));
        assert (r_pos_q[r_id] != alloc_pos_q[r_id]);
        assert (rlast == (r_chunk_end && exp_last_q[r_id][r_pos]));
        // Good data belongs to the head chunk of the ARID, beat by beat
        if (rresp == AXI_RESP_OKAY) begin
          assert (head_good);
          assert (data_id == r_id && data_pos == r_pos && data_beat == r_beat_q[r_id][0]);
        end else begin
          assert (rresp == AXI_RESP_SLVERR);
        end
      end
    end
  end

  // Reachability
  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (r_fire && rresp == AXI_RESP_OKAY && r_pos == 4'd1 && rlast);
      cover (r_fire && rresp == AXI_RESP_SLVERR && r_pos == 4'd1);
    end
  end

  // Every chunk that is not failed is sent in the cycle after it takes its tag
  logic sent_valid_q;
  logic [TAG_W-1:0] sent_tag_q;
  logic [FUNC_W-1:0] sent_func_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_valid_q <= 1'b0;
      sent_tag_q   <= '0;
      sent_func_q  <= '0;
    end else begin
      sent_valid_q <= tag_alloc && !tag_req.failed;
      sent_tag_q   <= tag;
      sent_func_q  <= tag_req.func;
    end
  end

  // The second completion port only fails tags, and the proof leaves it idle
  fdl_pkg::err_event_t err_bare;

  fdl_cpl_tracker #(
      .NUM_FUNCTIONS(NumFunctions),
      .NUM_TAGS     (NumTags)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tag_valid_o     (tag_valid),
      .tag_o           (tag),
      .tag_gen_o       (tag_gen),
      .tag_alloc_i     (tag_alloc),
      .tag_req_i       (tag_req),
      .sent_valid_i    (sent_valid_q),
      .sent_tag_i      (sent_tag_q),
      .sent_func_i     (sent_func_q),
      .cancel_valid_i  (1'b0),
      .cancel_tag_i    ('0),
      .cpl_valid_i     (cpl_valid),
      .cpl_i           (cpl),
      .cpl_bare_valid_i(1'b0),
      .cpl_bare_i      ('0),
      .p_retired_i     (p_retired_q),
      .np_purge_valid_i(np_purge_valid),
      .np_purge_tag_i  (np_purge_tag),
      .cto_code_i      (cto_code),
      .func_in_reset_i (func_in_reset),
      .link_down_i     (link_down_i),
      .s_axi_rid_o     (rid),
      .s_axi_rdata_o   (rdata),
      .s_axi_rresp_o   (rresp),
      .s_axi_rlast_o   (rlast),
      .s_axi_rvalid_o  (rvalid),
      .s_axi_rready_i  (rready_i),
      .err_o           (err),
      .err_bare_o      (err_bare),
      .func_busy_o     (func_busy)
  );

endmodule
