// Message port busy bound: a function in reset stops being busy within BusyBound cycles
//
// The port holds a function busy for a TLP of it in the register stage or toward misc
// port 2, and for each of its requests until the completion leaves msg_rx. A reset fails
// the requests still waiting, but a completion already buffered must leave first, so the
// bound rests on the consumers. We assume that misc port 2 and msg_rx are never stalled
// for more than MiscWait and RxWait cycles in a row, and that no two completion starts
// arrive back to back. msg_tx is free, so the bound counts from its latest TLP of the
// function. Payloads are tied to zero.

module fdl_msg_busy_fv
  import fdl_pkg::*;
#(
    localparam int unsigned NumFunctions = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  msg_tx_valid_i,
    input logic [TLP_HDR_W-1:0]  msg_tx_hdr_i,
    input logic                  msg_rx_ready_i,
    input logic                  msg_valid_i,
    input tlp_hdr_t              msg_hdr_i,
    input logic                  msg_sop_i,
    input logic                  msg_eop_i,
    input logic                  msg_cpl_valid_i,
    input tlp_hdr_t              msg_cpl_hdr_i,
    input logic                  msg_cpl_data_valid_i,
    input logic                  msg_cpl_sop_i,
    input logic                  msg_cpl_eop_i,
    input logic                  misc_ready_i,
    input logic                  link_down_i,
    input logic [NumFunctions-1:0] in_reset_i
);

  localparam int unsigned MiscWait = 2;
  localparam int unsigned RxWait = 2;
  localparam int unsigned NumTags = NUM_MSG_TAGS;
  // Most cycles between two picks of the completion arbiter while a tag waits, and from
  // a pick to the release of its tag
  localparam int unsigned PickGap = 9;
  localparam int unsigned ReleaseGap = 8;
  localparam int unsigned StageGap = 8;
  // A tag of a function in reset is ready by this age, or it fails
  localparam int unsigned ReadyBy = 2 * StageGap + 2;
  localparam int unsigned BusyBound = ReadyBy + PickGap * NumTags + ReleaseGap + 1;
  localparam int unsigned AgeW = 10;
  localparam int unsigned GapW = 5;

  typedef logic [AgeW-1:0] age_t;
  typedef logic [AgeW+1:0] sum_t;

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Unit under proof
  logic msg_tx_ready;
  logic msg_rx_valid;
  logic [TLP_HDR_W-1:0] msg_rx_hdr;
  logic [MSG_DATA_W-1:0] msg_rx_data;
  logic msg_ready;
  logic misc_valid;
  txq_desc_t misc_desc;
  logic [LINE_W-1:0] misc_line;
  err_event_t err;
  func_vec_t in_reset;
  func_vec_t busy;

  assign in_reset = func_vec_t'(in_reset_i);

  // Payloads are zero, because no control decision of the port reads them
  rx_beat_t msg;
  rx_beat_t msg_cpl;

  always_comb begin
    msg = '0;
    msg.hdr = msg_hdr_i;
    msg.sop = msg_sop_i;
    msg.eop = msg_eop_i;
    msg_cpl = '0;
    msg_cpl.hdr = msg_cpl_hdr_i;
    msg_cpl.data_valid = msg_cpl_data_valid_i;
    msg_cpl.sop = msg_cpl_sop_i;
    msg_cpl.eop = msg_cpl_eop_i;
  end

  fdl_msg_port #(
      .NUM_FUNCTIONS(NumFunctions)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .msg_tx_valid_i (msg_tx_valid_i),
      .msg_tx_ready_o (msg_tx_ready),
      .msg_tx_hdr_i   (msg_tx_hdr_i),
      .msg_tx_data_i  ('0),
      .msg_rx_valid_o (msg_rx_valid),
      .msg_rx_ready_i (msg_rx_ready_i),
      .msg_rx_hdr_o   (msg_rx_hdr),
      .msg_rx_data_o  (msg_rx_data),
      .msg_valid_i    (msg_valid_i),
      .msg_i          (msg),
      .msg_ready_o    (msg_ready),
      .msg_cpl_valid_i(msg_cpl_valid_i),
      .msg_cpl_i      (msg_cpl),
      .misc_valid_o   (misc_valid),
      .misc_desc_o    (misc_desc),
      .misc_line_o    (misc_line),
      .misc_ready_i   (misc_ready_i),
      .link_down_i    (link_down_i),
      .func_in_reset_i(in_reset),
      .err_o          (err),
      .func_busy_o    (busy)
  );

  // Function whose queue a TLP joins, from its header
  function automatic logic [FUNC_W-1:0] queue_function(tlp_hdr_t hdr);
    info_msg_t msg;
    info_cpl_t cpl;
    msg = info_msg_t'(hdr.info);
    cpl = info_cpl_t'(hdr.info);
    case (hdr.tlp_type)
      TLP_MSG, TLP_MSGD: return msg.target;
      TLP_INV_REQ, TLP_INV_CPL: return hdr.info[FUNC_W-1:0];
      TLP_CPL, TLP_CPLD: return cpl.completer;
      default: return req_function(hdr.req_id);
    endcase
  endfunction

  // Environment
  logic [3:0] misc_stall_q;
  logic [3:0] rx_stall_q;
  logic cpl_start_q;
  logic [FUNC_W-1:0] tx_function;

  assign tx_function = queue_function(tlp_hdr_t'(msg_tx_hdr_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      misc_stall_q <= '0;
      rx_stall_q <= '0;
      cpl_start_q <= 1'b0;
    end else begin
      misc_stall_q <= (misc_valid && !misc_ready_i) ? misc_stall_q + 1'b1 : '0;
      rx_stall_q <= (msg_rx_valid && !msg_rx_ready_i) ? rx_stall_q + 1'b1 : '0;
      cpl_start_q <= msg_cpl_valid_i && msg_cpl_sop_i;
    end
  end

  always_comb begin
    if (misc_stall_q >= 4'(MiscWait)) begin
      assume (misc_ready_i);
    end
    if (rx_stall_q >= 4'(RxWait)) begin
      assume (msg_rx_ready_i);
    end
    if (cpl_start_q) begin
      assume (!(msg_cpl_valid_i && msg_cpl_sop_i));
    end
  end

  // Age of each reset, counted again from one after every TLP of the function that msg_tx
  // hands over during the reset, because msg_tx may go on sending them
  age_t age_q[NumFunctions];
  age_t age[NumFunctions];
  logic [NumFunctions-1:0] tx_taken_q;

  always_comb begin
    for (int func = 0; func < NumFunctions; func++) begin
      age[func] = in_reset_i[func] ? age_q[func] + 1'b1 : '0;
      if (in_reset_i[func] && age_q[func] == '1) begin
        age[func] = '1;
      end
      if (in_reset_i[func] && tx_taken_q[func]) begin
        age[func] = age_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '{default: '0};
      tx_taken_q <= '0;
    end else begin
      age_q <= age;
      for (int func = 0; func < NumFunctions; func++) begin
        tx_taken_q[func] <= msg_tx_valid_i && msg_tx_ready && int'(tx_function) == func;
      end
    end
  end

  // Waits of the register stage and the misc port stage, counted from the handshake on
  // msg_tx
  typedef logic [GapW-1:0] gap_t;
  gap_t tx_wait_q;
  gap_t misc_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_wait_q <= '0;
      misc_wait_q <= '0;
    end else begin
      if (msg_tx_valid_i && msg_tx_ready) begin
        tx_wait_q <= '0;
      end else if (tx_wait_q != '1) begin
        tx_wait_q <= tx_wait_q + 1'b1;
      end
      if (u_dut.tx_send) begin
        misc_wait_q <= tx_wait_q + 1'b1;
      end else if (misc_wait_q != '1) begin
        misc_wait_q <= misc_wait_q + 1'b1;
      end
    end
  end

  // Picks of the completion arbiter. The gap counts the cycles since the latest pick or
  // the latest cycle with no tag waiting or on its way out, and each waiting tag counts the
  // cycles it has waited. We keep the arbiter's pointer as an index beside its mask. Every
  // pick that passes a waiting tag over moves the pointer closer to it, so its distance
  // from the pointer bounds the picks still ahead of it.
  localparam int unsigned TagW = $clog2(NumTags);

  logic [NumTags-1:0] waiting;
  logic [NumTags-1:0] mask;
  logic [TagW-1:0] pointer_q;
  gap_t pick_gap_q;
  age_t waited_q[NumTags];

  assign waiting = u_dut.deliver_request;
  assign mask = u_dut.u_deliver_arb.mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
      pick_gap_q <= '0;
      waited_q <= '{default: '0};
    end else begin
      if (u_dut.pick) begin
        pointer_q <= u_dut.deliver_index + 1'b1;
      end
      if (u_dut.pick || (waiting == '0 && !u_dut.read_pending_q && !u_dut.slot_valid_q)) begin
        pick_gap_q <= '0;
      end else if (pick_gap_q != '1) begin
        pick_gap_q <= pick_gap_q + 1'b1;
      end
      for (int tag = 0; tag < NumTags; tag++) begin
        if (!waiting[tag]) begin
          waited_q[tag] <= '0;
        end else if (waited_q[tag] != '1) begin
          waited_q[tag] <= waited_q[tag] + 1'b1;
        end
      end
    end
  end

  // Invariants for the induction step
  logic [NumTags-1:0] allocated_q;
  logic [NumTags-1:0] tag_in_reset;
  age_t tag_age[NumTags];

  always_comb begin
    for (int tag = 0; tag < NumTags; tag++) begin
      logic [FUNC_W-1:0] func;
      func = u_dut.tag_info_q[tag].func;
      tag_in_reset[tag] = int'(func) < NumFunctions && in_reset_i[func[1:0]];
      tag_age[tag] = age[func[1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else begin
      allocated_q <= u_dut.allocate;
    end
  end

  always_comb begin
    if (!init_q) begin
      assert (misc_stall_q <= 4'(MiscWait));
      assert (rx_stall_q <= 4'(RxWait));
      if (misc_stall_q != '0) begin
        assert (u_dut.misc_valid_q);
      end
      if (rx_stall_q != '0) begin
        assert (u_dut.out_valid_q);
      end
      assert (cpl_start_q == (u_dut.cpl_in_valid_q && u_dut.cpl_in_q.sop));
      assert (((u_dut.ready_q | u_dut.failed_q | u_dut.picked_q) & ~u_dut.outstanding_q) == '0);
      assert ((u_dut.ready_q & u_dut.failed_q) == '0);
      assert ((u_dut.picked_q & ~(u_dut.ready_q | u_dut.failed_q)) == '0);
      if (u_dut.read_pending_q) begin
        assert (u_dut.picked_q[u_dut.read_index_q]);
      end
      if (u_dut.slot_valid_q) begin
        assert (u_dut.picked_q[u_dut.slot_index_q]);
      end
      if ((u_dut.assembling_q || u_dut.write_valid_q) && !u_dut.assemble_failed_q) begin
        assert (u_dut.outstanding_q[u_dut.assemble_index_q] &&
                !u_dut.ready_q[u_dut.assemble_index_q] && !u_dut.picked_q[u_dut.assemble_index_q]);
      end
      assert (mask == ('1 << pointer_q) || (pointer_q == '0 && mask == '0));
      if (waiting != '0) begin
        assert (pick_gap_q < gap_t'(PickGap));
      end
      if (u_dut.read_pending_q || u_dut.slot_valid_q) begin
        assert (pick_gap_q < gap_t'(ReleaseGap));
      end
      if (u_dut.read_pending_q) begin
        assert (pick_gap_q == '0 && !u_dut.slot_valid_q);
      end
      if (u_dut.slot_valid_q) begin
        assert (pick_gap_q != '0);
        assert (pick_gap_q <= gap_t'(rx_stall_q) + gap_t'(RxWait + 2));
        if (u_dut.prefer_request_q) begin
          assert (pick_gap_q <= gap_t'(rx_stall_q) + 1'b1);
        end
      end
      if (!u_dut.read_pending_q && !u_dut.slot_valid_q) begin
        assert (pick_gap_q < gap_t'(ReleaseGap));
      end
      if (u_dut.tx_valid_q) begin
        assert (tx_wait_q < gap_t'(StageGap));
        assert (tx_wait_q <= gap_t'(misc_stall_q) + 1'b1);
        if (u_dut.tx_refuse) begin
          assert (tx_wait_q == '0 || (tx_wait_q == gap_t'(1) && !cpl_start_q));
        end
      end
      if (u_dut.misc_valid_q) begin
        assert (misc_wait_q < gap_t'(2 * StageGap));
        assert (misc_wait_q <= gap_t'(StageGap) + gap_t'(misc_stall_q));
      end
      for (int func = 0; func < NumFunctions; func++) begin
        if (in_reset_i[func]) begin
          if (u_dut.tx_valid_q && int'(u_dut.tx_func) == func) begin
            assert (age[func] <= age_t'(tx_wait_q) + 1'b1);
          end
          if (u_dut.misc_valid_q && int'(u_dut.misc_desc_q.func) == func) begin
            assert (age[func] <= age_t'(misc_wait_q) + 1'b1);
          end
        end
      end
      for (int tag = 0; tag < NumTags; tag++) begin
        if (u_dut.outstanding_q[tag] && !u_dut.failed_q[tag] && tag_in_reset[tag]) begin
          if (!u_dut.ready_q[tag]) begin
            assert (tag_age[tag] <= age_t'(1) ||
                    (allocated_q[tag] && tag_age[tag] <= age_t'(misc_wait_q) + 1'b1));
          end else if (!u_dut.picked_q[tag]) begin
            assert (sum_t'(tag_age[tag]) <= sum_t'(ReadyBy) + sum_t'(waited_q[tag]));
          end else begin
            assert (tag_age[tag] <= age_t'(ReadyBy + PickGap * NumTags) + age_t'(pick_gap_q));
          end
        end
      end
      for (int tag = 0; tag < NumTags; tag++) begin
        if (waiting[tag]) begin
          assert (sum_t'(waited_q[tag]) + sum_t'(PickGap) * sum_t'(TagW'(TagW'(tag) - pointer_q))
                  <= sum_t'(PickGap * (NumTags - 1)) + sum_t'(pick_gap_q));
        end
      end
      for (int tag = 0; tag < NumTags; tag++) begin
        if (u_dut.picked_q[tag]) begin
          assert ((u_dut.read_pending_q && int'(u_dut.read_index_q) == tag) ||
                  (u_dut.slot_valid_q && int'(u_dut.slot_index_q) == tag));
        end
      end
    end
  end

  // Property
  always_comb begin
    if (!init_q) begin
      for (int func = 0; func < NumFunctions; func++) begin
        if (age[func] > age_t'(BusyBound)) begin
          assert (!busy[func]);
        end
      end
    end
  end

  // Reachability: function 0 held busy in reset by a buffered completion, and function 1
  // going quiet in reset after a TLP of it waited on misc port 2
  logic [NumFunctions-1:0] busy_q;
  logic misc_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      misc_held_q <= 1'b0;
    end else begin
      busy_q <= busy[NumFunctions-1:0];
      if (!in_reset_i[1]) begin
        misc_held_q <= 1'b0;
      end else if (misc_valid && !misc_ready_i && misc_desc.func == FUNC_W'(1)) begin
        misc_held_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (busy[0] && age[0] >= age_t'(6) && u_dut.ready_q != '0);
      cover (busy_q[1] && !busy[1] && age[1] >= age_t'(3) && misc_held_q);
      cover (busy[2] && tx_taken_q[2] && age_q[2] >= age_t'(4));
    end
  end

  logic unused;
  assign unused = ^{msg_tx_ready, msg_rx_hdr, msg_rx_data, msg_ready, misc_line, err,
                    busy[$bits(func_vec_t)-1:NumFunctions]};

endmodule
