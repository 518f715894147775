// Message port: requests out with tag checks, completions back through the buffer, link down

module tb_fdl_msg_port;
  import fdl_pkg::*;

  localparam int unsigned Cycles = 40_000;
  localparam int unsigned LinkDownAt = 20_000;
  localparam int unsigned MsgDw = MSG_DATA_BYTES / 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic msg_tx_valid = 1'b0;
  logic msg_tx_ready;
  tlp_hdr_t msg_tx_hdr = '0;
  logic [MSG_DATA_W-1:0] msg_tx_data = '0;
  logic msg_rx_valid;
  logic msg_rx_ready = 1'b0;
  logic [TLP_HDR_W-1:0] msg_rx_hdr;
  logic [MSG_DATA_W-1:0] msg_rx_data;
  logic msg_valid = 1'b0;
  rx_beat_t msg = '0;
  logic msg_ready;
  logic msg_cpl_valid = 1'b0;
  rx_beat_t msg_cpl = '0;
  logic misc_valid;
  txq_desc_t misc_desc;
  logic [LINE_W-1:0] misc_line;
  logic misc_ready = 1'b0;
  logic link_down = 1'b0;
  func_vec_t func_in_reset = '0;
  err_event_t err;
  func_vec_t func_busy;

  fdl_msg_port u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .msg_tx_valid_i (msg_tx_valid),
      .msg_tx_ready_o (msg_tx_ready),
      .msg_tx_hdr_i   (msg_tx_hdr),
      .msg_tx_data_i  (msg_tx_data),
      .msg_rx_valid_o (msg_rx_valid),
      .msg_rx_ready_i (msg_rx_ready),
      .msg_rx_hdr_o   (msg_rx_hdr),
      .msg_rx_data_o  (msg_rx_data),
      .msg_valid_i    (msg_valid),
      .msg_i          (msg),
      .msg_ready_o    (msg_ready),
      .msg_cpl_valid_i(msg_cpl_valid),
      .msg_cpl_i      (msg_cpl),
      .misc_valid_o   (misc_valid),
      .misc_desc_o    (misc_desc),
      .misc_line_o    (misc_line),
      .misc_ready_i   (misc_ready),
      .link_down_i    (link_down),
      .func_in_reset_i(func_in_reset),
      .err_o          (err),
      .func_busy_o    (func_busy)
  );

  string test_name;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned sent = 0;
  int unsigned refused = 0;
  int unsigned completions = 0;
  int unsigned ur_made = 0;
  int unsigned requests_delivered = 0;
  int unsigned unexpected_sent = 0;
  int unsigned err_events = 0;
  int unsigned long_reads_refused = 0;
  bit long_reads;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Cycles + 5000) $fatal(1, "watchdog expired at cycle %0d", cycle);
    if (rst_n && err.valid) err_events++;
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  typedef struct {
    txq_desc_t desc;
    logic [LINE_W-1:0] line;
  } misc_item_t;

  typedef struct {
    tlp_hdr_t hdr;
    logic [MSG_DATA_W-1:0] data;
  } rx_item_t;

  misc_item_t misc_expected[$];
  rx_item_t request_expected[$];
  rx_item_t completion_expected[int];
  tlp_hdr_t open_request[int];
  tlp_hdr_t answer_queue[$];
  int tags_free[$];
  bit hold_answer[int];
  bit quiesce = 0;

  // Transmit side view of a TLP
  function automatic logic [FUNC_W-1:0] queue_function(tlp_hdr_t hdr);
    case (hdr.tlp_type)
      TLP_MSG, TLP_MSGD: return hdr.info[13:8];
      TLP_CPL, TLP_CPLD: return hdr.info[8:3];
      default: return hdr.req_id[FUNC_W-1:0];
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic send_tx(input tlp_hdr_t hdr, input logic [MSG_DATA_W-1:0] data);
    @(negedge clk);
    msg_tx_valid = 1'b1;
    msg_tx_hdr   = hdr;
    msg_tx_data  = data;
    do @(posedge clk); while (!msg_tx_ready);
    @(negedge clk);
    msg_tx_valid = 1'b0;
  endtask

  function automatic tlp_hdr_t random_request(input int tag, input bit write);
    tlp_hdr_t  hdr;
    info_cfg_t info;
    hdr = '0;
    info = '0;
    info.target = FUNC_W'($urandom_range(63));
    info.reg_num = 10'($urandom_range(1023));
    hdr.tlp_type = write ? TLP_CFGWR : TLP_CFGRD;
    hdr.len_dw = 1;
    hdr.req_id = 16'($urandom_range(63));
    hdr.tag = TAG_W'(tag);
    hdr.gen = GEN_W'($urandom());
    hdr.vc = 1'($urandom_range(1));
    hdr.first_be = 4'hF;
    hdr.info = 64'(info);
    return hdr;
  endfunction

  // Requests and messages toward the link
  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "fdl_msg_port_unit";
    long_reads = $test$plusargs("long_reads");
    for (int tag = 0; tag < int'(NUM_MSG_TAGS); tag++)
    tags_free.push_back(int'(MSG_TAG_BASE) + tag);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    while (cycle < Cycles) begin
      tlp_hdr_t hdr;
      logic [MSG_DATA_W-1:0] data;
      int kind;
      misc_item_t item;
      data = {16{$urandom()}};
      for (int dw = 0; dw < int'(MsgDw); dw++) data[32*dw+:32] = $urandom();
      kind = $urandom_range(9);
      if (long_reads && kind == 9 && tags_free.size() > 0 && !link_down) begin
        // An MRd longer than 16 DWs is refused and logged, and its tag stays free
        hdr = random_request(tags_free[$urandom_range(tags_free.size() - 1)], 0);
        hdr.tlp_type = TLP_MRD;
        hdr.len_dw = LEN_W'($urandom_range(MsgDw + 1, 64));
        hdr.last_be = 4'hF;
        send_tx(hdr, data);
        refused++;
        long_reads_refused++;
      end else if (kind < 5 && tags_free.size() > 0 && !link_down) begin
        // Request with a free tag
        int position;
        position = $urandom_range(tags_free.size() - 1);
        hdr = random_request(tags_free[position], $urandom_range(1) == 1);
        tags_free.delete(position);
        open_request[int'(hdr.tag)] = hdr;
        // Messages are never translated, so they carry no epoch tag
        item.desc = '0;
        item.desc.func = queue_function(hdr);
        item.desc.hdr = hdr;
        item.line = LINE_W'(data[31:0]);
        misc_expected.push_back(item);
        if ($test$plusargs("verbose")) $display("%0t new request tag %0d", $time, hdr.tag);
        send_tx(hdr, data);
        sent++;
      end else if (kind < 6 && open_request.size() > 0) begin
        // Request with a tag still open is refused
        int tags[$];
        tags.delete();
        foreach (open_request[tag]) tags.push_back(tag);
        hdr = random_request(tags[$urandom_range(tags.size()-1)], 0);
        hold_answer[int'(hdr.tag)] = 1;
        if ($test$plusargs("verbose")) $display("%0t refused tag %0d", $time, hdr.tag);
        send_tx(hdr, data);
        refused++;
        repeat (3) @(posedge clk);
        hold_answer.delete(int'(hdr.tag));
      end else begin
        // Message with data, payload at DW 0 of the line
        info_msg_t info;
        int length;
        length = $urandom_range(1, MsgDw);
        hdr = '0;
        info = '0;
        info.code = 8'($urandom());
        info.target = FUNC_W'($urandom_range(63));
        hdr.tlp_type = TLP_MSGD;
        hdr.len_dw = LEN_W'(length);
        hdr.req_id = 16'($urandom_range(63));
        hdr.info = 64'(info);
        for (int dw = length; dw < int'(MsgDw); dw++) data[32*dw+:32] = '0;
        item.desc = '0;
        item.desc.func = info.target;
        item.desc.hdr = hdr;
        item.line = LINE_W'(data);
        misc_expected.push_back(item);
        send_tx(hdr, data);
        sent++;
      end
      repeat ($urandom_range(0, 6)) @(posedge clk);
    end
  end

  // Transmit queue side: checks every TLP and answers requests as the peer would
  always @(posedge clk) begin
    if (rst_n && misc_valid && misc_ready) begin
      misc_item_t item;
      if (misc_expected.size() == 0) begin
        fail("misc port sent a TLP that nobody sent");
      end else begin
        item = misc_expected.pop_front();
        if (misc_desc !== item.desc) fail("misc descriptor differs");
        if (tlp_has_data(item.desc.hdr.tlp_type)) begin
          for (int dw = 0; dw < int'(item.desc.hdr.len_dw); dw++) begin
            if (misc_line[32*dw+:32] !== item.line[32*dw+:32]) fail("misc payload differs");
          end
        end
        if (tlp_class(item.desc.hdr.tlp_type) == CLASS_NP && !link_down) begin
          answer_queue.push_back(item.desc.hdr);
        end
      end
    end
  end

  always @(negedge clk) begin
    misc_ready   <= $urandom_range(3) != 0;
    msg_rx_ready <= $urandom_range(3) != 0;
  end

  // Peer completions, some with two lines, and now and then one nobody asked for
  initial begin
    wait (rst_n);
    forever begin
      @(negedge clk);
      msg_cpl_valid = 1'b0;
      if (answer_queue.size() > 0 && $urandom_range(3) == 0 && !link_down && !quiesce) begin
        tlp_hdr_t request;
        tlp_hdr_t hdr;
        info_cpl_t info;
        rx_item_t expected;
        int start;
        int length;
        logic [2*LINE_W-1:0] lines;
        request = answer_queue.pop_front();
        if (!open_request.exists(int'(request.tag))) continue;
        if (hold_answer.exists(int'(request.tag))) begin
          answer_queue.push_back(request);
          continue;
        end
        length = (request.tlp_type == TLP_CFGRD) ? $urandom_range(1, MsgDw) : 0;
        start = $urandom_range(0, LINE_DW - 1);
        info = '0;
        info.status = CPL_SC;
        info.completer = request.info[5:0];
        info.lower_addr = 7'(4 * start);
        info.byte_count = 13'(4 * length);
        hdr = '0;
        hdr.tlp_type = (length > 0) ? TLP_CPLD : TLP_CPL;
        hdr.len_dw = LEN_W'(length);
        hdr.req_id = request.req_id;
        hdr.tag = request.tag;
        hdr.gen = request.gen;
        hdr.vc = request.vc;
        hdr.info = 64'(info);
        expected.hdr = hdr;
        expected.data = '0;
        lines = '0;
        for (int dw = 0; dw < length; dw++) begin
          logic [31:0] value;
          value = $urandom();
          expected.data[32*dw+:32] = value;
          lines[32*(start+dw)+:32] = value;
        end
        completion_expected[int'(request.tag)] = expected;
        open_request.delete(int'(request.tag));
        msg_cpl = '0;
        msg_cpl.hdr = hdr;
        msg_cpl.data = lines[LINE_W-1:0];
        msg_cpl.data_valid = length > 0;
        msg_cpl.sop = 1'b1;
        msg_cpl.eop = !(length > 0 && start + length > int'(LINE_DW));
        msg_cpl_valid = 1'b1;
        if (!msg_cpl.eop) begin
          @(negedge clk);
          msg_cpl.data = lines[2*LINE_W-1:LINE_W];
          msg_cpl.sop  = 1'b0;
          msg_cpl.eop  = 1'b1;
        end
      end else if ($urandom_range(200) == 0 && cycle < Cycles) begin
        msg_cpl = '0;
        msg_cpl.hdr.tlp_type = TLP_CPL;
        msg_cpl.hdr.tag = MSG_TAG_BASE + TAG_W'($urandom_range(NUM_MSG_TAGS - 1));
        msg_cpl.hdr.gen = GEN_W'($urandom());
        msg_cpl.hdr.req_id = 16'h8000;
        msg_cpl.sop = 1'b1;
        msg_cpl.eop = 1'b1;
        msg_cpl_valid = 1'b1;
        unexpected_sent++;
      end
    end
  end

  // Received requests from the receive buffer
  initial begin
    wait (rst_n);
    while (cycle < Cycles) begin
      rx_item_t item;
      info_msg_t info;
      int length;
      @(negedge clk);
      if ($urandom_range(7) != 0) continue;
      length = $urandom_range(0, MsgDw);
      info = '0;
      info.code = 8'($urandom());
      msg = '0;
      msg.hdr.tlp_type = (length > 0) ? TLP_MSGD : TLP_MSG;
      msg.hdr.len_dw = LEN_W'(length);
      msg.hdr.info = 64'(info);
      for (int dw = 0; dw < length; dw++) msg.data[32*dw+:32] = $urandom();
      msg.data_valid = length > 0;
      msg.sop = 1'b1;
      msg.eop = 1'b1;
      msg_valid = 1'b1;
      item.hdr = msg.hdr;
      item.data = msg.data[MSG_DATA_W-1:0];
      request_expected.push_back(item);
      do @(posedge clk); while (!msg_ready);
      @(negedge clk);
      msg_valid = 1'b0;
    end
  end

  // Link down in mid-traffic: every open request gets a UR completion
  initial begin
    // Completions already on their way are let through first
    wait (cycle == LinkDownAt - 100);
    quiesce = 1;
    wait (cycle == LinkDownAt);
    @(negedge clk);
    link_down = 1'b1;
    foreach (open_request[tag]) begin
      rx_item_t  expected;
      info_cpl_t info;
      info = '0;
      info.status = CPL_UR;
      info.completer = open_request[tag].info[5:0];
      expected.hdr = '0;
      expected.hdr.tlp_type = TLP_CPL;
      expected.hdr.req_id = open_request[tag].req_id;
      expected.hdr.tag = open_request[tag].tag;
      expected.hdr.gen = open_request[tag].gen;
      expected.hdr.vc = open_request[tag].vc;
      expected.hdr.info = 64'(info);
      expected.data = '0;
      completion_expected[tag] = expected;
      ur_made++;
    end
    open_request.delete();
    answer_queue.delete();
    repeat (200) @(posedge clk);
    @(negedge clk);
    link_down = 1'b0;
    quiesce   = 0;
  end

  // msg_rx checks
  always @(posedge clk) begin
    if (rst_n && msg_rx_valid && msg_rx_ready) begin
      tlp_hdr_t hdr;
      hdr = tlp_hdr_t'(msg_rx_hdr);
      if (tlp_class(hdr.tlp_type) == CLASS_CPL) begin
        if (!completion_expected.exists(int'(hdr.tag))) begin
          fail($sformatf("completion for tag %0d that is not expected", hdr.tag));
        end else begin
          if (hdr !== completion_expected[int'(hdr.tag)].hdr) fail("completion header differs");
          if (msg_rx_data !== completion_expected[int'(hdr.tag)].data) begin
            fail($sformatf("completion data for tag %0d differs", hdr.tag));
          end
          completion_expected.delete(int'(hdr.tag));
          tags_free.push_back(int'(hdr.tag));
          completions++;
        end
      end else begin
        rx_item_t item;
        if (request_expected.size() == 0) begin
          fail("request delivered that was not received");
        end else begin
          item = request_expected.pop_front();
          if (hdr !== item.hdr || msg_rx_data !== item.data) fail("request differs");
          requests_delivered++;
        end
      end
    end
  end

  // Busy follows the open requests
  always @(posedge clk) begin
    if (rst_n && cycle > 10 && !link_down && func_busy === '0 && open_request.size() > 2) begin
      fail("function busy is low while requests are open");
    end
  end

  initial begin
    wait (cycle == Cycles + 2000);
    $display("%0d sent, %0d refused, %0d completions, %0d UR made, %0d requests, %0d errors logged",
             sent, refused, completions, ur_made, requests_delivered, err_events);
    if (completion_expected.size() != 0) fail("completions never delivered");
    if (misc_expected.size() != 0) fail("TLPs never sent to the queues");
    if (request_expected.size() != 0) fail("received requests never delivered");
    if (err_events != refused + unexpected_sent) begin
      fail($sformatf(
           "%0d errors logged for %0d refused and %0d unexpected",
           err_events,
           refused,
           unexpected_sent
           ));
    end
    if (long_reads) $display("%0d long reads refused", long_reads_refused);
    if (errors == 0 && completions > 100 && ur_made > 0 && refused > 0 && unexpected_sent > 0 &&
        (!long_reads || long_reads_refused > 0)) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED: %s with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
