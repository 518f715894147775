  //--------------------------------------------------------------------------
  // Read tests

  task automatic wait_until_sent(dma_req r, int unsigned limit);
    int unsigned start = cycle;
    while (r.pieces_sent == 0 && !r.ended && cycle - start < limit) @(posedge clk);
  endtask

  // Offers a read and checks that its first request is sent within limit cycles
  task automatic read_goes_through(dma_req r, int unsigned limit, string context_text);
    int unsigned start = cycle;
    issue(r);
    wait_until_sent(r, limit + 20);
    check(r.pieces_sent != 0 && cycle - start <= limit, $sformatf(
          "%s: read of function %0d sent %0d cycles after it was offered", context_text,
          r.func, cycle - start));
  endtask

  // A read of function 1 with ARID 5 misses and its answer is held. Reads of
  // other functions with ARID 5, a read of function 1 with ARID 6 and one with
  // ARID 5 on a cached page all send their requests while the miss waits. Their
  // tags come after the miss's, which is the order the tracker returns R in.
  task automatic test_read_pass_miss();
    dma_req miss, passers[$], same_func_other_id, same_func_same_id;
    longint unsigned miss_key;
    ats_enable = 64'h0A;
    miss_key = key_of(1, page_of(1, 0));
    held[miss_key] = 1'b1;
    cached[key_of(1, page_of(1, 1))] = 1'b1;
    cached[key_of(3, page_of(3, 0))] = 1'b1;
    miss = new_read(1, 8'd5, page_of(1, 0), 64, 6);
    issue(miss);
    while (!miss.looked) @(posedge clk);
    for (int n = 0; n < 9; n++) begin
      int unsigned func = 2 + n % 3;
      dma_req r = new_read(func, 8'd5, page_of(func, (func == 3) ? 0 : n), 128 * n, 1 + n % 3);
      passers.push_back(r);
      issue(r);
    end
    same_func_other_id = new_read(1, 8'd6, page_of(1, 1), 0, 2);
    issue(same_func_other_id);
    same_func_same_id = new_read(1, 8'd5, page_of(1, 1), 512, 2);
    issue(same_func_same_id);
    wait_cycles(600);
    foreach (passers[i]) begin
      check(passers[i].ended && !passers[i].failed, $sformatf(
            "read %0d of function %0d with ARID 5 waited behind the miss", passers[i].seq,
            passers[i].func));
    end
    check(same_func_other_id.ended && !same_func_other_id.failed,
          "a read of function 1 with ARID 6 waited behind its function's miss");
    check(same_func_same_id.ended && !same_func_same_id.failed,
          "a hit of function 1 with ARID 5 waited behind the miss");
    check(miss.split_done && miss.pieces_sent == 0 && !miss.result_done,
          "the miss sent a request or lost its tags before its answer");
    held.delete(miss_key);
    drain(20000);
    check(!miss.failed && miss.pieces_sent == 3, "the miss did not send its three requests");
    foreach (passers[i]) begin
      check(passers[i].first_sent_cycle < miss.first_sent_cycle,
            "a later read's request left after the miss's");
    end
  endtask

  // One function at each of its limits while other functions' reads go through.
  // Function 1 first fills its 48 entries with held misses, which also take its
  // 24 lookup ids, then its 256 tags with 16 held 4 KB misses. A further read of
  // function 1 must then wait for room without taking a tag.
  task automatic test_read_limits();
    dma_req late;
    int unsigned start;
    ats_enable = 64'h0A;
    cached[key_of(3, page_of(3, 0))] = 1'b1;

    // Entries and lookup ids
    for (int n = 0; n < 48; n++) begin
      held[key_of(1, page_of(1, n))] = 1'b1;
      issue(new_read(1, 8'(n % 4), page_of(1, n), 0, 1));
    end
    start = cycle;
    while (reads_waiting(1) < 48 && cycle - start < 2000) @(posedge clk);
    wait_cycles(100);
    check(reads_waiting(1) == 48, $sformatf("%0d reads of function 1 waiting, 48 expected",
                                            reads_waiting(1)));
    check(lookups_out(1) + 1 >= DMA_READ_FUNC_LOOKUPS &&
              lookups_out(1) <= DMA_READ_FUNC_LOOKUPS, $sformatf(
          "function 1 holds %0d lookup ids, %0d or one less expected", lookups_out(1),
          DMA_READ_FUNC_LOOKUPS));
    for (int n = 0; n < 16; n++) begin
      int unsigned func = 2 + n % 2;
      read_goes_through(new_read(func, 8'(n % 4), page_of(func, 0), 256 * (n % 16), 2), 30,
                        "function 1 at its entry and lookup limits");
    end
    late = new_read(1, 8'd9, page_of(1, 60), 0, 1);
    held[key_of(1, page_of(1, 60))] = 1'b1;
    issue(late);
    wait_cycles(200);
    check(!late.started, "function 1 took a 49th entry");
    check(lookups_out(1) <= DMA_READ_FUNC_LOOKUPS, "function 1 took more than its lookup ids");
    held.delete();
    drain(40000);

    // Tags
    for (int n = 0; n < 16; n++) begin
      held[key_of(1, page_of(1, 100 + n))] = 1'b1;
      issue(new_read(1, 8'(n % 4), page_of(1, 100 + n), 0, 32));
    end
    start = cycle;
    while (reads_waiting(1) < 16 && cycle - start < 2000) @(posedge clk);
    wait_cycles(50);
    check(split_order.size() == 0 && reads_waiting(1) == 16,
          "16 reads of 4 KB of function 1 did not all take their tags");
    for (int n = 0; n < 8; n++) begin
      int unsigned func = 2 + n % 2;
      read_goes_through(new_read(func, 8'(n % 4), page_of(func, 0), 256 * n, 2), 30,
                        "function 1 at its tag limit");
    end
    late = new_read(1, 8'd9, page_of(1, 120), 0, 32);
    held[key_of(1, page_of(1, 120))] = 1'b1;
    issue(late);
    wait_cycles(200);
    check(!late.started, "function 1 took more than 256 tags");
    held.delete();
    drain(40000);
  endtask

  // Reads of function 1 hold their tags while their answers are held. A reset of
  // function 1, or a link down, cancels every piece within a few cycles, and
  // function 1 stops counting as busy while its lookups are still out. The late
  // answers are ok, so their epochs come back.
  task automatic test_read_reset_waiting(bit link);
    dma_req waiting[$], other[$];
    int unsigned start;
    ats_enable = 64'h02;
    reset_answers_fail = 1'b0;
    for (int n = 0; n < 6; n++) begin
      dma_req r = new_read(1, 8'(n % 3), page_of(1, n), 0, 1 + 6 * n);
      held[key_of(1, page_of(1, n))] = 1'b1;
      waiting.push_back(r);
      issue(r);
    end
    start = cycle;
    while (reads_waiting(1) < 6 && cycle - start < 500) @(posedge clk);
    wait_cycles(20);
    check(busy[1] && lookups_out(1) == 6, "function 1 not busy with six reads waiting");
    for (int n = 0; n < 4; n++) begin
      dma_req r = new_read(2, 8'(n % 3), page_of(2, n), 0, 2);
      other.push_back(r);
      issue(r);
    end
    if (link) set_link(1'b0);
    else set_reset(1, 1'b1);
    wait_cycles(60);
    foreach (waiting[i]) begin
      check(waiting[i].ended && waiting[i].failed, $sformatf(
            "read %0d of function 1 not ended at the %s", waiting[i].seq,
            link ? "link down" : "reset"));
    end
    check(!busy[1], "function 1 busy with every read cancelled");
    check(lookups_out(1) == 6, "the held lookups were answered early");
    if (!link) begin
      wait_cycles(40);
      foreach (other[i]) check(other[i].ended && !other[i].failed, "a read of function 2 failed");
    end
    held.delete();
    wait_cycles(400);
    if (link) set_link(1'b1);
    else set_reset(1, 1'b0);
    random_traffic(100, 30);
    drain(40000);
  endtask

  // Translation is decided when a read is accepted. A read accepted with the
  // enable bit set and still missing when software clears the bit ends with
  // SLVERR on every piece (the cache answers ok=0 and logs it), and the bridge
  // logs nothing. A read accepted after the clear goes out untranslated, and a
  // translated 4 KB read whose pieces are being sent when the bit clears keeps
  // its translation on every piece.
  task automatic test_read_ats_enable();
    dma_req held_read, after, long_read;
    longint unsigned held_key;
    pte_t fault_entry;
    int unsigned start;
    ats_enable = 64'h02;
    cached[key_of(1, page_of(1, 1))] = 1'b1;
    held_key = key_of(1, page_of(1, 0));
    held[held_key] = 1'b1;
    held_read = new_read(1, 8'd3, page_of(1, 0), 0, 4);
    issue(held_read);
    rd_ready_percent = 5;
    long_read = new_read(1, 8'd4, page_of(1, 1), 0, 32);
    issue(long_read);
    start = cycle;
    while (long_read.pieces_sent < 2 && cycle - start < 2000) @(posedge clk);
    check(long_read.pieces_sent >= 2 && long_read.pieces_sent < 16,
          "the 4 KB read was not being sent when the bit cleared");
    @(posedge clk);
    ats_enable[1] <= 1'b0;
    after = new_read(1, 8'd5, page_of(1, 2), 0, 2);
    issue(after);
    fault_entry = pte_of(1, page_of(1, 0));
    fault_entry.fault = 1'b1;
    page_table[held_key] = fault_entry;
    held.delete(held_key);
    rd_ready_percent = 80;
    drain(20000);
    check(held_read.failed && held_read.pieces_sent == 0,
          "the read that missed across the clear was not failed whole");
    check(!long_read.failed && long_read.marked && long_read.pieces_sent == 16,
          "the 4 KB read lost its translation after the clear");
    check(!after.ats && !after.looked && !after.failed,
          "the read accepted after the clear was translated or failed");
    check(errors_seen == 0, "the bridge logged the failed translation itself");
  endtask

  // Reads fill the sender and its output queue while the transmit queues take
  // nothing, and the link goes down for two cycles. Every piece not yet queued
  // must be cancelled, also those whose turn comes after the link is back.
  task automatic test_read_link_blip();
    dma_req queued[$];
    int unsigned failed = 0;
    ats_enable = 64'h00;
    rd_ready_percent = 0;
    for (int n = 0; n < 12; n++) begin
      dma_req r = new_read(2, 8'(n % 4), page_of(2, n), 0, 4);
      queued.push_back(r);
      issue(r);
    end
    wait_cycles(80);
    set_link(1'b0);
    set_link(1'b1);
    rd_ready_percent = 80;
    drain(20000);
    foreach (queued[i]) if (queued[i].failed) failed++;
    $display("MEASURED read link blip: %0d of %0d reads failed", failed, queued.size());
    check(failed >= 8, $sformatf("only %0d reads failed across the link down", failed));
    random_traffic(60, 30);
    drain(20000);
  endtask

  // No tags are offered, so one read waits at the splitter head and one behind
  // it in the queue of two while the link goes down and comes back. Both must
  // fail when tags return, although the link is up by their turn. A read
  // accepted after the link is back goes through.
  task automatic test_read_link_queued();
    dma_req queued[$], after;
    int unsigned start;
    ats_enable = 64'h00;
    tag_percent = 0;
    for (int n = 0; n < 2; n++) begin
      dma_req r = new_read(2, 8'(n), page_of(2, n), 0, 4);
      queued.push_back(r);
      issue(r);
    end
    start = cycle;
    while ((ar_queue.size() != 0 || arvalid) && cycle - start < 200) @(posedge clk);
    wait_cycles(10);
    check(split_order.size() == 2, "the two reads are not both waiting in the splitter");
    set_link(1'b0);
    wait_cycles(5);
    set_link(1'b1);
    wait_cycles(20);
    after = new_read(2, 8'd3, page_of(2, 3), 0, 4);
    issue(after);
    wait_cycles(20);
    tag_percent = 80;
    drain(20000);
    foreach (queued[i]) begin
      check(queued[i].failed && queued[i].pieces_sent == 0, $sformatf(
            "read %0d waited in the splitter queue across a link down and was not failed",
            queued[i].seq));
    end
    check(!after.failed && after.pieces_sent != 0, "the read accepted after the link down failed");
    random_traffic(60, 30);
    drain(20000);
  endtask

  // The sender holds 4 KB reads while the transmit queues take nothing, and the
  // link goes down twice within a few cycles. The reads still queued in the
  // sender must fail, which a one-bit session stamp would miss after the
  // second link down.
  task automatic test_read_link_twice();
    dma_req queued[$];
    int unsigned failed = 0, met = 0, down_at;
    ats_enable = 64'h00;
    rd_ready_percent = 0;
    for (int n = 0; n < 8; n++) begin
      dma_req r = new_read(2, 8'(n % 4), page_of(2, n), 0, 32);
      queued.push_back(r);
      issue(r);
    end
    wait_cycles(150);
    down_at = cycle;
    set_link(1'b0);
    set_link(1'b1);
    set_link(1'b0);
    set_link(1'b1);
    rd_ready_percent = 80;
    drain(20000);
    foreach (queued[i]) begin
      if (queued[i].accept_cycle > down_at) continue;
      met++;
      if (queued[i].failed) failed++;
    end
    $display("MEASURED read link twice: %0d of %0d reads met by the link downs failed", failed,
             met);
    check(met >= 4, $sformatf("only %0d reads were accepted before the link downs", met));
    check(failed == met, $sformatf("only %0d of %0d reads failed across two link downs", failed,
                                   met));
    random_traffic(60, 30);
    drain(20000);
  endtask

  // A request of function 3 has been judged sent and waits in the sender's
  // output queue behind one of function 2 while the transmit queues take
  // nothing. A reset of function 3 starts, and function 3 must stay busy until
  // the request has left the bridge.
  task automatic test_read_reset_port();
    dma_req ahead, target;
    int unsigned start;
    bit busy_dropped = 1'b0;
    ats_enable = 64'h00;
    rd_ready_percent = 0;
    ahead = new_read(2, 8'd1, page_of(2, 0), 0, 2);
    target = new_read(3, 8'd1, page_of(3, 0), 0, 2);
    issue(ahead);
    issue(target);
    start = cycle;
    while (target.pieces_sent == 0 && cycle - start < 500) @(posedge clk);
    check(target.pieces_sent != 0 && !target.failed,
          "the read of function 3 was not judged sent before the reset");
    wait_cycles(5);
    set_reset(3, 1'b1);
    for (int n = 0; n < 100; n++) begin
      if (rd_valid && !busy[3]) busy_dropped = 1'b1;
      @(posedge clk);
    end
    check(!busy_dropped, "function 3 went idle in its reset while its request waited at the port");
    rd_ready_percent = 80;
    start = cycle;
    while (busy[3] && cycle - start < 200) @(posedge clk);
    check(!busy[3] && !rd_valid, "function 3 still busy after its request left");
    set_reset(3, 1'b0);
    drain(20000);
    random_traffic(60, 30);
    drain(20000);
  endtask

  // Function 1 holds all its 256 tags with held misses, and a further read of
  // function 1 waits at the splitter head with a read of function 2 behind it.
  // A reset of function 1 marks the head read, which takes its one failed tag
  // at once instead of waiting for the cancels to bring the tag count down, so
  // the read of function 2 is cut within a few cycles. Its request then waits
  // behind the cancels of function 1's pieces in the sender.
  task automatic test_read_marked_at_limit();
    dma_req late, behind;
    int unsigned start, cut;
    ats_enable = 64'h02;
    reset_answers_fail = 1'b0;
    for (int n = 0; n < 16; n++) begin
      held[key_of(1, page_of(1, 100 + n))] = 1'b1;
      issue(new_read(1, 8'(n % 4), page_of(1, 100 + n), 0, 32));
    end
    start = cycle;
    while (reads_waiting(1) < 16 && cycle - start < 2000) @(posedge clk);
    wait_cycles(50);
    check(split_order.size() == 0 && reads_waiting(1) == 16,
          "16 reads of 4 KB of function 1 did not all take their tags");
    late = new_read(1, 8'd9, page_of(1, 120), 0, 32);
    held[key_of(1, page_of(1, 120))] = 1'b1;
    issue(late);
    behind = new_read(2, 8'd9, page_of(2, 0), 0, 2);
    issue(behind);
    wait_cycles(100);
    check(!late.started && !behind.started, "the read of function 1 did not wait at its limit");
    set_reset(1, 1'b1);
    start = cycle;
    while (!behind.started && cycle - start < 400) @(posedge clk);
    cut = cycle - start;
    while (behind.pieces_sent == 0 && cycle - start < 400) @(posedge clk);
    $display("MEASURED marked read at the limit: the read behind it cut after %0d cycles, %s",
             cut, $sformatf("sent after %0d", cycle - start));
    check(late.failed && !late.started, "the marked read at the head did not fail whole");
    check(behind.started && cut <= 10, $sformatf(
          "the read behind the marked one waited %0d cycles for its first piece", cut));
    check(behind.pieces_sent != 0, "the read behind the marked one was never sent");
    held.delete();
    wait_cycles(600);
    set_reset(1, 1'b0);
    drain(40000);
    random_traffic(60, 30);
    drain(20000);
  endtask

  // Functions 1 and 2 each offer 14 reads of 2 KB, whose requests stay in the transmit
  // queues' non-posted store as behind held posted writes. Each may hold 64 of them there
  // and takes a read while it holds 16 or fewer, and function 3's reads, with nothing in the
  // store, go through at once. Once the store lets the held requests go, every read ends.
  task automatic test_read_np_share();
    dma_req reads[$];
    np_hold[1] = 1'b1;
    np_hold[2] = 1'b1;
    for (int n = 0; n < 14; n++) begin
      for (int func = 1; func <= 2; func++) begin
        dma_req r = new_read(func, 8'(n % 4), page_of(func, n), 0, 16);
        reads.push_back(r);
        issue(r);
      end
    end
    wait_cycles(600);
    for (int func = 1; func <= 2; func++) begin
      check(np_in_store.exists(func) && np_in_store[func] > 16, $sformatf(
            "function %0d has only %0d requests in the store, more than 16 expected", func,
            np_in_store.exists(func) ? np_in_store[func] : 0));
    end
    for (int n = 0; n < 8; n++) begin
      read_goes_through(new_read(3, 8'(4 + n % 4), page_of(3, n), 0, 4), 40,
                        "functions 1 and 2 at their non-posted shares");
    end
    np_hold.delete();
    drain(40000);
    foreach (reads[i]) begin
      check(reads[i].ended && !reads[i].failed && reads[i].pieces_sent == 8, $sformatf(
            "read %0d of function %0d did not send its 8 requests", reads[i].seq,
            reads[i].func));
    end
  endtask

  // Functions 1 and 2 each fill their non-posted share with four 4 KB reads whose
  // translations come back together, and function 3, which holds none when its translations
  // come back, takes three, so the store holds 176 requests. Further reads of function 2 and
  // of function 4 then wait in the table for the share. A reset of function 2 (held), of
  // function 4, or a link down must fail the waiting reads of the functions it meets without
  // waiting for the store, and the others keep waiting.
  task automatic test_read_np_reset(int unsigned mode);
    dma_req fill[$], waiting[$];
    int unsigned start, stored, worst = 0;
    int unsigned fill_reads[4] = '{0, 4, 4, 3};
    bit all_ended;
    string what = mode == 0 ? "reset of held function 2" :
        mode == 1 ? "reset of function 4" : "link down";
    ats_enable = 64'h0E;
    reset_answers_fail = 1'b0;

    // Fill
    for (int func = 1; func <= 3; func++) begin
      for (int n = 0; n < fill_reads[func]; n++) begin
        held[key_of(func, page_of(func, n))] = 1'b1;
        fill.push_back(new_read(func, 8'(n), page_of(func, n), 0, 32));
        issue(fill[$]);
      end
    end
    start = cycle;
    while (!(lookups_out(1) == 4 && lookups_out(2) == 4 && lookups_out(3) == 3) &&
           cycle - start < 2000) begin
      @(posedge clk);
    end
    wait_cycles(miss_max + 20);
    for (int func = 1; func <= 3; func++) begin
      np_hold[func] = 1'b1;
      for (int n = 0; n < fill_reads[func]; n++) held.delete(key_of(func, page_of(func, n)));
      wait_cycles(200);
    end
    foreach (fill[i]) begin
      check(fill[i].ended && !fill[i].failed && fill[i].pieces_sent == 16, $sformatf(
            "read %0d of function %0d did not send its 16 requests into the store", fill[i].seq,
            fill[i].func));
    end
    stored = 0;
    foreach (np_in_store[func]) stored += np_in_store[func];
    $display("MEASURED non-posted store after the fill: %0d, %0d and %0d requests of functions 1 to 3",
             np_in_store[1], np_in_store[2], np_in_store[3]);
    check(stored + 3 * DMA_READ_CHUNKS > DMA_READ_NP_TOTAL, $sformatf(
          "%0d requests in the non-posted store, too few to close the total", stored));

    // Reads that wait for the share
    for (int n = 0; n < 4; n++) begin
      cached[key_of(2, page_of(2, 8 + n))] = 1'b1;
      waiting.push_back(new_read(2, 8'(4 + n), page_of(2, 8 + n), 0, 8));
      issue(waiting[$]);
      waiting.push_back(new_read(4, 8'(4 + n), page_of(4, n), 0, 8));
      issue(waiting[$]);
    end
    wait_cycles(200);
    foreach (waiting[i]) begin
      check(waiting[i].started && waiting[i].pieces_sent == 0 && !waiting[i].ended, $sformatf(
            "read %0d of function %0d did not wait for the share", waiting[i].seq,
            waiting[i].func));
    end
    check(busy[2] && busy[4], "functions 2 and 4 not busy with reads waiting");

    case (mode)
      0: set_reset(2, 1'b1);
      1: set_reset(4, 1'b1);
      default: set_link(1'b0);
    endcase
    start = cycle;
    while ((mode != 1 && busy[2] || mode != 0 && busy[4]) && cycle - start < 4 * ResetQuietBound) begin
      @(posedge clk);
    end
    $display("MEASURED %s with the non-posted total closed: busy for %0d cycles", what,
             cycle - start);
    check(cycle - start <= ResetQuietBound, $sformatf(
          "the %s kept its functions busy for %0d cycles with the non-posted total closed", what,
          cycle - start));
    do begin
      @(posedge clk);
      all_ended = 1'b1;
      foreach (waiting[i]) begin
        if (mode == 2 || (mode == 0) == (waiting[i].func == 2)) begin
          if (!waiting[i].ended) all_ended = 1'b0;
        end
      end
    end while (!all_ended && cycle - start < ResetEndBound);
    foreach (waiting[i]) begin
      if (mode == 2 || (mode == 0) == (waiting[i].func == 2)) begin
        check(waiting[i].ended && waiting[i].failed && waiting[i].pieces_sent == 0, $sformatf(
              "read %0d of function %0d waiting for the share did not fail at the %s",
              waiting[i].seq, waiting[i].func, what));
        if (waiting[i].ended && waiting[i].end_cycle - start > worst) begin
          worst = waiting[i].end_cycle - start;
        end
      end else begin
        check(!waiting[i].ended && waiting[i].pieces_sent == 0, $sformatf(
              "read %0d of function %0d left the table with the non-posted total closed",
              waiting[i].seq, waiting[i].func));
      end
    end
    $display("MEASURED %s with the non-posted total closed: waiting reads failed within %0d cycles",
             what, worst);

    case (mode)
      0: set_reset(2, 1'b0);
      1: set_reset(4, 1'b0);
      default: set_link(1'b1);
    endcase
    np_hold.delete();
    drain(40000);
    foreach (waiting[i]) begin
      if (!(mode == 2 || (mode == 0) == (waiting[i].func == 2))) begin
        check(!waiting[i].failed && waiting[i].pieces_sent == 4, $sformatf(
              "read %0d of function %0d did not send its 4 requests", waiting[i].seq,
              waiting[i].func));
      end
    end
    random_traffic(60, 30);
    drain(20000);
  endtask

  // Requests of the bridge in the non-posted store, as the store counts them
  function automatic int unsigned np_held(int unsigned func);
    return np_in_store.exists(func) ? np_in_store[func] : 0;
  endfunction

  function automatic int unsigned np_held_total();
    int unsigned total = 0;
    foreach (np_in_store[func]) total += np_in_store[func];
    return total;
  endfunction

  // Whether the shares let a new read of func be sent, once every earlier pick is counted
  function automatic bit np_read_fits(int unsigned func);
    return np_held(func) <= NpOpenShare && np_held_total() <= NpOpenTotal &&
        (np_held(func) == 0 || np_held_total() <= NpOpenReserve);
  endfunction

  // Functions 1 and 2 are stalled, 1 on VC 0 and 2 on VC 1, while they and function 3 offer
  // reads on both VCs. Only the reads of a stalled function and VC wait in the table. Those
  // of function 1 go once its stall ends, and a reset of function 2 fails its stalled reads
  // without waiting for the stall.
  task automatic test_read_np_stall();
    dma_req stalled[2][$], others[$];
    int unsigned start;
    bit all_ended;
    ats_enable = 64'h00;
    @(posedge clk);
    posted_stall[0][1] <= 1'b1;
    posted_stall[1][2] <= 1'b1;
    wait_cycles(4);
    for (int n = 0; n < 6; n++) begin
      for (int func = 1; func <= 3; func++) begin
        for (int vc = 0; vc < 2; vc++) begin
          dma_req r = new_read(func, 8'(n % 4), page_of(func, 2 * n + vc), 0, 4);
          r.tc = 4 * vc + $urandom % 4;
          check(int'(TcVcMap[r.tc]) == vc, "the TC to VC map of the testbench changed");
          if (func == 1 && vc == 0) stalled[0].push_back(r);
          else if (func == 2 && vc == 1) stalled[1].push_back(r);
          else others.push_back(r);
          issue(r);
        end
      end
    end
    wait_cycles(400);
    foreach (others[i]) begin
      check(others[i].ended && !others[i].failed && others[i].pieces_sent == 2, $sformatf(
            "read %0d of function %0d on VC %0d waited beside the stalls", others[i].seq,
            others[i].func, TcVcMap[others[i].tc]));
    end
    for (int func = 1; func <= 2; func++) begin
      foreach (stalled[func-1][i]) begin
        dma_req r = stalled[func-1][i];
        check(r.started && r.pieces_sent == 0 && !r.ended, $sformatf(
              "read %0d of function %0d on its stalled VC %0d was sent", r.seq, func,
              TcVcMap[r.tc]));
      end
    end

    // The stall of function 1 ends
    @(posedge clk);
    posted_stall[0][1] <= 1'b0;
    start = cycle;
    do begin
      @(posedge clk);
      all_ended = 1'b1;
      foreach (stalled[0][i]) if (!stalled[0][i].ended) all_ended = 1'b0;
    end while (!all_ended && cycle - start < 200);
    $display("MEASURED stall end: the stalled reads of function 1 ended %0d cycles after it",
             cycle - start);
    foreach (stalled[0][i]) begin
      check(stalled[0][i].ended && !stalled[0][i].failed && stalled[0][i].pieces_sent == 2,
            $sformatf("read %0d of function 1 not sent within 200 cycles of its stall end",
                      stalled[0][i].seq));
    end
    foreach (stalled[1][i]) begin
      check(stalled[1][i].pieces_sent == 0, $sformatf(
            "read %0d of function 2 on VC 1 was sent at the stall end of function 1",
            stalled[1][i].seq));
    end

    // A reset of function 2 fails its stalled reads while the stall lasts
    set_reset(2, 1'b1);
    start = cycle;
    while (busy[2] && cycle - start < 4 * ResetQuietBound) @(posedge clk);
    $display("MEASURED reset of a stalled function: busy for %0d cycles", cycle - start);
    check(!busy[2] && cycle - start <= ResetQuietBound, $sformatf(
          "function 2 busy for %0d cycles into its reset with its reads stalled", cycle - start));
    do begin
      @(posedge clk);
      all_ended = 1'b1;
      foreach (stalled[1][i]) if (!stalled[1][i].ended) all_ended = 1'b0;
    end while (!all_ended && cycle - start < 200);
    $display("MEASURED reset of a stalled function: its reads ended within %0d cycles",
             cycle - start);
    foreach (stalled[1][i]) begin
      check(stalled[1][i].ended && stalled[1][i].failed && stalled[1][i].pieces_sent == 0,
            $sformatf("stalled read %0d of function 2 did not fail at its reset",
                      stalled[1][i].seq));
    end
    set_reset(2, 1'b0);
    @(posedge clk);
    posted_stall[1][2] <= 1'b0;
    drain(20000);
    random_traffic(60, 30);
    drain(20000);
  endtask

  // Offers one read of func with the given pieces while every request stays in the store,
  // and checks that it is sent or waits as np_read_fits says
  task automatic np_step(int unsigned func, int unsigned pieces, ref dma_req waiting[$]);
    bit fits = np_read_fits(func);
    int unsigned own = np_held(func), total = np_held_total();
    dma_req r = new_read(func, 8'(func % 4), page_of(func, 32 + reads.size() % 200), 0,
                         2 * pieces);
    issue(r);
    wait_until_sent(r, 150);
    wait_cycles(60);
    if (fits) begin
      check(r.pieces_sent == pieces && np_held_total() == total + pieces, $sformatf(
            "a read of %0d pieces of function %0d, holding %0d of %0d, was not sent", pieces,
            func, own, total));
    end else begin
      check(r.started && r.pieces_sent == 0, $sformatf(
            "a read of %0d pieces of function %0d, holding %0d of %0d, was sent", pieces, func,
            own, total));
      waiting.push_back(r);
    end
  endtask

  // Functions from func on, which hold none, take one read each of up to 16 pieces until
  // the store holds total requests
  task automatic np_fill(ref int unsigned func, input int unsigned total, ref dma_req waiting[$]);
    while (np_held_total() < total && func <= NpStepFunctions) begin
      int unsigned pieces = total - np_held_total();
      np_step(func, pieces < 16 ? pieces : 16, waiting);
      func++;
    end
    check(np_held_total() == total, $sformatf(
          "%0d requests in the store after the fill to %0d", np_held_total(), total));
  endtask

  // Functions take reads one at a time while the store keeps every request. Function 2
  // waits for its share at 32. Functions that hold none bring the total to NpOpenReserve,
  // where function 1, which holds one request, takes a read, and at one more function 3
  // waits. Functions that hold none then take reads at 143 and 144 and one waits at 145, as
  // does function 1. Then twelve functions offer 4 KB reads back to back while the store
  // lets one function's requests go now and then, so that picks meet the changes of the
  // counts, and 64 and 192 are never passed.
  task automatic test_read_np_total();
    dma_req waiting[$], stress[$];
    int unsigned next = 3;
    ats_enable = 64'h00;
    for (int func = 1; func <= NpStepFunctions; func++) np_hold[func] = 1'b1;

    np_step(1, 1, waiting);
    np_step(2, 16, waiting);
    np_step(2, 16, waiting);
    np_step(2, 1, waiting);
    np_fill(next, NpOpenReserve, waiting);
    check(np_held(1) == 1 && np_held(3) == 16, $sformatf(
          "functions 1 and 3 holding %0d and %0d before their steps at %0d", np_held(1),
          np_held(3), NpOpenReserve));
    np_step(1, 1, waiting);
    np_step(3, 1, waiting);
    np_fill(next, NpOpenTotal - 1, waiting);
    np_step(next++, 1, waiting);
    np_step(next++, 1, waiting);
    check(np_held_total() == NpOpenTotal + 1 && np_held(1) == 2 && np_held(next - 1) == 1,
          $sformatf("%0d requests in the store, functions 1 and %0d holding %0d and %0d, after the step at %0d",
                    np_held_total(), next - 1, np_held(1), np_held(next - 1), NpOpenTotal));
    np_step(next, 1, waiting);
    np_step(1, 1, waiting);
    check(waiting.size() == 4, $sformatf("%0d reads wait, 4 expected", waiting.size()));
    $display("MEASURED total: %0d requests in the store, %0d reads waiting", np_held_total(),
             waiting.size());
    np_hold.delete();
    drain(40000);
    foreach (waiting[i]) begin
      check(!waiting[i].failed && waiting[i].pieces_sent == (waiting[i].beats + 1) / 2,
            $sformatf("waiting read %0d of function %0d did not send its requests",
                      waiting[i].seq, waiting[i].func));
    end

    // Back to back
    ar_gap = 0;
    tag_percent = 100;
    rd_ready_percent = 100;
    np_total_most = 0;
    np_share_most = 0;
    for (int func = 1; func <= 12; func++) np_hold[func] = 1'b1;
    for (int n = 0; n < 4; n++) begin
      for (int func = 1; func <= 12; func++) begin
        stress.push_back(new_read(func, 8'(n), page_of(func, 64 + n), 0, 32));
        issue(stress[$]);
      end
    end
    for (int round = 0; round < 80; round++) begin
      int unsigned func = 1 + $urandom % 12;
      wait_cycles(20 + $urandom % 20);
      np_hold.delete(func);
      wait_cycles(1 + $urandom % 6);
      np_hold[func] = 1'b1;
    end
    $display("MEASURED total back to back: at most %0d requests in the store, %0d of one function",
             np_total_most, np_share_most);
    check(np_total_most > NpOpenTotal, $sformatf(
          "at most %0d requests in the store, the total was never tried", np_total_most));
    np_hold.delete();
    drain(40000);
    foreach (stress[i]) begin
      check(!stress[i].failed && stress[i].pieces_sent == 16, $sformatf(
            "read %0d of function %0d did not send its 16 requests", stress[i].seq,
            stress[i].func));
    end
  endtask

  // Functions that hold none take 16 requests each into the store, which keeps every
  // request, up to NpOpenReserve. There function 1 takes one more read, and one above it
  // function 2 waits, while the next function, which holds none, takes a read and then
  // waits for its second, as further functions take the total to 145, where the next one
  // waits. Once the functions from the one that held none are let go, the two waiting
  // reads of functions that now hold none are sent and that of function 2 still waits,
  // until function 1 is let go too. Then functions 1 to 8 each offer four 2 KB reads that
  // stay in the store, and the 2-piece reads of function 9 must still go through one after
  // another, because three 8-piece picks above NpOpenReserve leave the total within
  // NpOpenTotal.
  task automatic test_read_np_reserve();
    dma_req waiting[$], flood[$];
    int unsigned vf_most = 0, start, next = 1, fresh, last;
    bit sampling;
    ats_enable = 64'h00;
    for (int func = 1; func <= NpStepFunctions; func++) np_hold[func] = 1'b1;

    // Steps
    np_fill(next, NpOpenReserve, waiting);
    np_step(1, 1, waiting);
    np_step(2, 1, waiting);
    fresh = next++;
    np_step(fresh, 16, waiting);
    np_step(fresh, 1, waiting);
    np_fill(next, NpOpenTotal, waiting);
    np_step(next++, 1, waiting);
    last = next;
    np_step(last, 1, waiting);
    check(np_held_total() == NpOpenTotal + 1 && waiting.size() == 3, $sformatf(
          "%0d requests in the store and %0d reads waiting, %0d and 3 expected",
          np_held_total(), waiting.size(), NpOpenTotal + 1));
    begin
      int unsigned below = 0;
      for (int func = 1; func < fresh; func++) below += np_held(func);
      $display("MEASURED reserve: %0d requests in the store, %0d of functions 1 to %0d, %0d reads waiting",
               np_held_total(), below, fresh - 1, waiting.size());
    end

    // Functions from the one that held none let go
    for (int func = fresh; func < last; func++) np_hold.delete(func);
    start = cycle;
    while (!(waiting[1].pieces_sent == 1 && waiting[2].pieces_sent == 1) && cycle - start < 400) begin
      @(posedge clk);
    end
    wait_cycles(60);
    check(waiting[1].pieces_sent == 1 && waiting[2].pieces_sent == 1, $sformatf(
          "the waiting reads of functions %0d and %0d sent %0d and %0d requests once %0d to %0d held none",
          fresh, last, waiting[1].pieces_sent, waiting[2].pieces_sent, fresh, last - 1));
    check(waiting[0].pieces_sent == 0 && np_held_total() == NpOpenReserve + 2, $sformatf(
          "function 2 sent %0d requests with %0d in the store, %0d of them its own",
          waiting[0].pieces_sent, np_held_total(), np_held(2)));
    np_hold.delete(1);
    wait_until_sent(waiting[0], 200);
    check(waiting[0].pieces_sent == 1, "the read of function 2 was not sent once function 1 held none");
    np_hold.delete();
    drain(40000);
    foreach (waiting[i]) begin
      check(waiting[i].ended && !waiting[i].failed && waiting[i].pieces_sent == 1, $sformatf(
            "waiting read %0d of function %0d did not send its request", waiting[i].seq,
            waiting[i].func));
    end

    // Eight functions fill the store, and the reserve serves another one
    check(NpOpenReserve + 3 * 8 <= NpOpenTotal, $sformatf(
          "three 8-piece picks above %0d pass %0d, so the case does not apply", NpOpenReserve,
          NpOpenTotal));
    for (int func = 1; func <= 8; func++) np_hold[func] = 1'b1;
    for (int n = 0; n < 4; n++) begin
      for (int func = 1; func <= 8; func++) begin
        flood.push_back(new_read(func, 8'(n), page_of(func, 96 + n), 0, 16));
        issue(flood[$]);
      end
    end
    wait_cycles(600);
    sampling = 1'b1;
    fork
      while (sampling) begin
        int unsigned held = 0;
        for (int func = 1; func <= 8; func++) held += np_held(func);
        if (held > vf_most) vf_most = held;
        @(posedge clk);
      end
    join_none
    for (int n = 0; n < 16; n++) begin
      read_goes_through(new_read(9, 8'(n % 4), page_of(9, 128 + n), 0, 4), 40,
                        "functions 1 to 8 holding their reads in the store");
    end
    sampling = 1'b0;
    $display("MEASURED reserve: functions 1 to 8 held at most %0d requests in the store",
             vf_most);
    check(vf_most > NpOpenReserve && vf_most <= NpOpenReserve + 3 * 8, $sformatf(
          "functions 1 to 8 held %0d requests in the store, more than %0d and at most %0d expected",
          vf_most, NpOpenReserve, NpOpenReserve + 3 * 8));
    np_hold.delete();
    drain(40000);
    foreach (flood[i]) begin
      check(!flood[i].failed && flood[i].pieces_sent == 8, $sformatf(
            "read %0d of function %0d did not send its 8 requests", flood[i].seq,
            flood[i].func));
    end
  endtask
