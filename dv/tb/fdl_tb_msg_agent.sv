// Message port agent: sends configuration requests and checks their completions
module fdl_tb_msg_agent
  import fdl_pkg::*;
  import fdl_tb_pkg::*;
#(
  parameter int SIDE = 0
) (
  input logic clk_i,
  input logic rst_ni,
  fdl_tb_msg_if msg
);

  fdl_tb_cfg_req send_queue[$];
  fdl_tb_cfg_req waiting[int];
  fdl_tb_cfg_req current;
  bit raw_sending = 0;
  tlp_hdr_t raw_hdrs[$];
  logic [MSG_DATA_W-1:0] raw_datas[$];
  int unsigned raw_sent = 0;
  // TLPs of the test that are followed to their end: memory reads wait here for their
  // completion, and the far agent expects the messages
  fdl_tb_msg_tlp tlp_queue[$];
  fdl_tb_msg_tlp raw_item;
  fdl_tb_msg_tlp read_waiting[int];
  fdl_tb_msg_tlp expected_rx[$];
  int free_tags[$];
  int rx_stall = 10;
  int unsigned completions = 0;
  int unsigned unexpected = 0;
  fdl_tb_rng rng;

  initial begin
    for (int t = 0; t < NUM_MSG_TAGS; t++) free_tags.push_back(int'(MSG_TAG_BASE) + t);
  end

  function automatic void seed(longint unsigned value);
    rng = new(value * 16 + 64'(SIDE) + 3000);
  endfunction

  function automatic void push(fdl_tb_cfg_req req);
    send_queue.push_back(req);
  endfunction

  function automatic int pending();
    return send_queue.size() + waiting.num() + ((current != null) ? 1 : 0) + tlp_queue.size() +
        read_waiting.num() + ((raw_item != null) ? 1 : 0) + expected_rx.size();
  endfunction

  function automatic bit idle();
    return send_queue.size() == 0 && current == null && !raw_sending && !msg.tx_valid &&
        raw_hdrs.size() == 0 && tlp_queue.size() == 0;
  endfunction

  // A TLP of the test's own making, sent as it is with no completion awaited
  function automatic void push_raw(tlp_hdr_t hdr, logic [MSG_DATA_W-1:0] data);
    raw_hdrs.push_back(hdr);
    raw_datas.push_back(data);
  endfunction

  // A TLP followed to its end. A memory read takes a free message tag when it is offered.
  function automatic void push_tlp(fdl_tb_msg_tlp item);
    item.t_queued = longint'(cycle);
    tlp_queue.push_back(item);
  endfunction

  // A message that the far agent sends, to be delivered on this port
  function automatic void expect_rx(fdl_tb_msg_tlp item);
    expected_rx.push_back(item);
  endfunction

  // Drives a request at the next clock edge, ahead of anything else and even
  // while the port is held in reset, so that the edge after that samples it
  bit offer_due = 0;

  function automatic void offer_next(fdl_tb_cfg_req req);
    if (!idle() || free_tags.size() == 0)
      tb_error($sformatf("%s message port offer while busy", side_name(SIDE)));
    send_queue.push_front(req);
    offer_due = 1;
  endfunction

  function automatic void send_next();
    current = send_queue.pop_front();
    current.tag = TAG_W'(free_tags.pop_front());
    msg.tx_hdr <= request_header(current);
    msg.tx_data <= {{(MSG_DATA_W - 32) {1'b0}}, current.wdata};
    msg.tx_valid <= 1'b1;
  endfunction

  function automatic void flush();
    send_queue.delete();
    waiting.delete();
    current = null;
    raw_sending = 0;
    raw_hdrs.delete();
    raw_datas.delete();
    tlp_queue.delete();
    raw_item = null;
    read_waiting.delete();
    expected_rx.delete();
    free_tags.delete();
    for (int t = 0; t < NUM_MSG_TAGS; t++) free_tags.push_back(int'(MSG_TAG_BASE) + t);
  endfunction

  function automatic tlp_hdr_t request_header(fdl_tb_cfg_req req);
    tlp_hdr_t  hdr;
    info_cfg_t info;
    hdr = '0;
    hdr.tlp_type = req.is_write ? TLP_CFGWR : TLP_CFGRD;
    hdr.len_dw = LEN_W'(1);
    hdr.vc = req.vc;
    hdr.req_id = 16'd0;
    hdr.tag = req.tag;
    hdr.first_be = req.is_write ? req.be : 4'hF;
    info = '0;
    info.target = FUNC_W'(req.target);
    info.reg_num = 10'(req.reg_num);
    hdr.info = info;
    return hdr;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg.tx_valid <= 1'b0;
      msg.rx_ready <= 1'b0;
      if (offer_due) send_next();
      offer_due = 0;
    end else begin
      if (msg.tx_valid && msg.tx_ready) begin
        if (raw_sending) begin
          raw_sending = 0;
          raw_sent++;
          if (raw_item != null) begin
            raw_item.taken   = 1;
            raw_item.t_taken = longint'(cycle);
            if (raw_item.hdr.tlp_type == TLP_MRD) read_waiting[int'(raw_item.hdr.tag)] = raw_item;
            if (raw_item.txn != null) ref_model.on_msg_taken(raw_item.txn);
            raw_item = null;
          end
        end else begin
          current.t_issue = longint'(cycle);
          waiting[int'(current.tag)] = current;
          current = null;
        end
        msg.tx_valid <= 1'b0;
      end

      // Translation completions and invalidations of the host model go first
      if (SIDE == HOST) ats_host.tick(longint'(cycle));
      if (offer_due && current == null && !raw_sending) begin
        send_next();
      end else if (SIDE == HOST && current == null && !raw_sending && ats_host.tx_pending()) begin
        tlp_hdr_t raw_hdr;
        logic [MSG_DATA_W-1:0] raw_data;
        ats_host.tx_pop(raw_hdr, raw_data);
        raw_sending = 1;
        msg.tx_hdr   <= raw_hdr;
        msg.tx_data  <= raw_data;
        msg.tx_valid <= 1'b1;
      end else if (current == null && !raw_sending && raw_hdrs.size() > 0) begin
        raw_sending = 1;
        msg.tx_hdr   <= raw_hdrs.pop_front();
        msg.tx_data  <= raw_datas.pop_front();
        msg.tx_valid <= 1'b1;
      end else if (current == null && !raw_sending && send_queue.size() > 0 &&
                   free_tags.size() > 0) begin
        send_next();
      end else if (current == null && !raw_sending && tlp_queue.size() > 0 &&
                   (tlp_queue[0].hdr.tlp_type != TLP_MRD || free_tags.size() > 0)) begin
        raw_item = tlp_queue.pop_front();
        if (raw_item.hdr.tlp_type == TLP_MRD) raw_item.hdr.tag = TAG_W'(free_tags.pop_front());
        raw_sending = 1;
        msg.tx_hdr   <= raw_item.hdr;
        msg.tx_data  <= raw_item.data;
        msg.tx_valid <= 1'b1;
      end
      offer_due = 0;

      if (msg.rx_valid && msg.rx_ready) receive(tlp_hdr_t'(msg.rx_hdr), msg.rx_data);
      msg.rx_ready <= !rng.chance(rx_stall);
    end
  end

  function automatic void receive(tlp_hdr_t hdr, logic [MSG_DATA_W-1:0] data);
    info_cpl_t info;
    fdl_tb_cfg_req req;
    info = info_cpl_t'(hdr.info);
    if (hdr.tlp_type == TLP_TRANS_REQ || hdr.tlp_type == TLP_INV_CPL) begin
      ats_host.on_msg_rx(SIDE, hdr, data);
      return;
    end
    if (hdr.tlp_type == TLP_MSG || hdr.tlp_type == TLP_MSGD) begin
      foreach (expected_rx[i]) begin
        if (!expected_rx[i].delivered_as(hdr, data)) continue;
        expected_rx[i].done   = 1;
        expected_rx[i].t_done = longint'(cycle);
        expected_rx.delete(i);
        return;
      end
    end
    if ((hdr.tlp_type == TLP_CPL || hdr.tlp_type == TLP_CPLD) &&
        read_waiting.exists(int'(hdr.tag))) begin
      fdl_tb_msg_tlp item;
      item = read_waiting[int'(hdr.tag)];
      read_waiting.delete(int'(hdr.tag));
      free_tags.push_back(int'(hdr.tag));
      item.done   = 1;
      item.t_done = longint'(cycle);
      ref_model.on_msg_read_cpl(item.txn, item.hdr, hdr, data);
      return;
    end
    if ((hdr.tlp_type != TLP_CPL && hdr.tlp_type != TLP_CPLD) || !waiting.exists(
            int'(hdr.tag)
        )) begin
      unexpected++;
      tb_error($sformatf(
               "%s message port delivered TLP type %02h tag %0d that nobody waits for",
               side_name(
                   SIDE
               ),
               hdr.tlp_type,
               hdr.tag
               ));
      return;
    end
    req = waiting[int'(hdr.tag)];
    waiting.delete(int'(hdr.tag));
    free_tags.push_back(int'(hdr.tag));
    completions++;
    req.done   = 1;
    req.t_done = longint'(cycle);
    req.status = info.status;
    req.rdata  = data[31:0];
    if (!req.status_any) begin
      tb_check(
          info.status == req.exp_status, $sformatf(
          "%s completed with status %0d, expected %0d", req.describe(), info.status, req.exp_status
          ));
    end
    tb_check(int'(info.completer) == req.target || info.status != CPL_SC, $sformatf(
             "%s completed by function %0d", req.describe(), info.completer));
    tb_check(hdr.tlp_type == ((!req.is_write && info.status == CPL_SC) ? TLP_CPLD : TLP_CPL),
             $sformatf("%s completed with type %02h", req.describe(), hdr.tlp_type));
    if (req.check_data && info.status == CPL_SC) begin
      tb_check(req.rdata == req.exp_data, $sformatf(
               "%s returned %08h, expected %08h", req.describe(), req.rdata, req.exp_data));
    end
  endfunction
endmodule
