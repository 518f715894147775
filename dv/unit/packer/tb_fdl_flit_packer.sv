// Flit packer against an unpacking model that walks first_start and lengths

module tb_fdl_flit_packer;
  import fdl_pkg::*;

  localparam int unsigned NumP = 1500;
  localparam int unsigned NumNp = 1200;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  link_state_e link_state = LINK_UP;

  logic [1:0] p_valid = '0;
  tx_chunk_t p_chunk[2];
  logic p_ready;
  logic np_valid = 1'b0;
  tx_np_tlp_t np_tlp;
  logic np_ready;
  xlat_tag_t xlat_release[3];
  logic [1:0] tlp_count;
  logic flit_full, flit_partial;
  logic flit_take;
  flit_body_t flit_body;

  fdl_flit_packer dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .link_state_i  (link_state),
      .p_valid_i     (p_valid),
      .p_chunk_i     (p_chunk),
      .p_ready_o     (p_ready),
      .np_valid_i    (np_valid),
      .np_tlp_i      (np_tlp),
      .np_ready_o    (np_ready),
      .flit_full_o   (flit_full),
      .flit_partial_o(flit_partial),
      .flit_take_i   (flit_take),
      .flit_body_o   (flit_body),
      .xlat_release_o(xlat_release),
      .tlp_count_o   (tlp_count)
  );

  always #1 clk = ~clk;

  `include "tlp_stream.svh"

  int unsigned empty_slots = 0;
  int unsigned starved_slots = 0;
  int unsigned offer_percent = 100;
  logic saturated = 1'b1;
  int unsigned saturated_slots = 0;
  int unsigned saturated_starved = 0;
  int unsigned held_cycles = 0;
  int unsigned held_starved = 0;
  logic [1:0] held_recent = '0;
  int unsigned saturated_cycles = 0;
  int unsigned take_percent = 95;

  // Lanes: an offer stays until taken, as the queues must hold it
  always @(posedge clk) begin
    if (!rst_n) begin
      p_valid  <= '0;
      np_valid <= 1'b0;
    end else begin
      logic [1:0] p_next;
      if (p_valid[0] && p_ready) begin
        note_chunk_accepted(chunk_q.pop_front());
        if (p_valid[1]) note_chunk_accepted(chunk_q.pop_front());
        p_next = '0;
      end else begin
        p_next = p_valid;
      end
      if (p_next == '0 && chunk_q.size() != 0 && $urandom_range(99) < offer_percent) begin
        p_next[0] = 1'b1;
        p_next[1] = (chunk_q.size() > 1) && (saturated || $urandom_range(3) != 0);
      end
      p_valid <= p_next;
      p_chunk[0] <= (chunk_q.size() > 0) ? chunk_q[0] : 'x;
      p_chunk[1] <= (chunk_q.size() > 1) ? chunk_q[1] : 'x;

      if (np_valid && np_ready) note_np_accepted(np_q.pop_front());
      if (!(np_valid && !np_ready)) begin
        np_valid <= (np_q.size() > 0) && ($urandom_range(99) < offer_percent);
        np_tlp   <= (np_q.size() > 0) ? np_q[0] : 'x;
      end
    end
  end

  // Framer model: 25 slots every 48 cycles, with some slots held back
  logic slot;
  logic take_was_partial = 1'b0;
  logic lanes_busy_at_take = 1'b0;
  assign slot = ((cycles * 25) / 48) != (((cycles + 1) * 25) / 48);

  always @(posedge clk) begin
    if (rst_n && slot && saturated) saturated_slots++;
    if (rst_n && saturated && p_valid[0] && !p_ready) held_cycles++;
    if (rst_n && saturated) saturated_cycles++;
    held_recent <= {held_recent[0], p_valid[0] && !p_ready};
    if (rst_n && slot && !flit_full) begin
      if (!flit_partial) empty_slots++;
      if (p_valid[0] || np_valid) starved_slots++;
      if (saturated) saturated_starved++;
      if (saturated && held_recent != '0) held_starved++;
    end
  end

  // The take is driven in the slot cycle, as the framer does
  logic take_now;
  logic take_allowed = 1'b0;
  always @(posedge clk) take_allowed <= ($urandom_range(99) < take_percent);
  assign take_now = rst_n && slot && (flit_full || flit_partial) && take_allowed;

  always @(posedge clk) begin
    if (rst_n && take_now) begin
      take_was_partial   <= !flit_full;
      lanes_busy_at_take <= p_valid[0] || np_valid;
    end
  end

  logic take_q = 1'b0;
  always @(posedge clk) take_q <= take_now;

  always @(posedge clk) begin
    if (rst_n && take_q) unpack_flit(flit_body, take_was_partial, lanes_busy_at_take, 1'b1);
  end

  assign flit_take = take_now;

  // Translation tags and TLP starts from the packer
  int unsigned tlp_count_sum = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      check_releases(xlat_release);
      tlp_count_sum += int'(tlp_count);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog expired after %0d cycles", cycles);
  end

  initial begin
    int unsigned seed;
    string test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "flit_packer";
    dma512 = $test$plusargs("dma512");
    void'($urandom(seed));

    for (int n = 0; n < NumP; n++) make_posted();
    for (int n = 0; n < NumNp; n++) make_non_posted();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Phase one saturates the lanes, phase two thins them out
    wait (chunk_q.size() < NumP);
    saturated = 1'b0;
    offer_percent = 30;
    take_percent = 80;
    wait (chunk_q.size() == 0 && np_q.size() == 0);
    repeat (400) @(posedge clk);

    if (expected_p.size() != 0 || expected_np.size() != 0) begin
      $error("%0d posted and %0d NP TLPs never came out", expected_p.size(), expected_np.size());
      errors++;
    end
    if (three_flit_tlps == 0) begin
      $error("no TLP straddled three flits");
      errors++;
    end
    if (pad_flits == 0 && !dma512) begin
      $error("the eight-start limit was never reached");
      errors++;
    end
    if (waited_tlps == 0) begin
      $error("no TLP waited for the next flit");
      errors++;
    end
    if (partial_flits == 0) begin
      $error("no partial flit was closed");
      errors++;
    end
    if (tlp_count_sum != tlps_placed) begin
      $error("TLP start count %0d, %0d TLPs placed", tlp_count_sum, tlps_placed);
      errors++;
    end

    // Link down with full lane registers: no take, so the ring fills and the
    // lanes hold their offers, and link down drops them with their tags
    take_percent = 0;
    offer_percent = 100;
    saturated = 1'b1;
    dma512 = 1'b0;

    // Every TLP of this phase carries a tag, so the lanes hold tags at the link down
    all_tagged = 1'b1;
    for (int n = 0; n < 60; n++) make_posted();
    for (int n = 0; n < 20; n++) make_non_posted();
    wait (p_valid[0] && !p_ready && np_valid && !np_ready);
    repeat (4) @(posedge clk);
    if (!(release_due[0].size() != 0 || release_due[1].size() != 0)) begin
      $error("no tagged TLP was held in the packer at link down");
      errors++;
    end
    link_state <= LINK_DOWN;
    repeat (4) @(posedge clk);
    check_all_released();
    $display("flits %0d (partial %0d, start-limit %0d), TLPs %0d posted %0d NP, three-flit %0d",
             flits, partial_flits, pad_flits, got_p, got_np, three_flit_tlps);
    $display("TLPs moved to the next flit to end within three flits: %0d", waited_tlps);
    $display("slots without a complete flit %0d, of them with TLPs offered %0d", empty_slots,
             starved_slots);
    $display("saturated lanes: %0d of %0d slots found no complete flit", saturated_starved,
             saturated_slots);
    $display("posted lane held back in %0d of %0d cycles, %0d slots starved after a hold",
             held_cycles, saturated_cycles, held_starved);
    $display("translation tags released: %0d NP, %0d posted", tags_released[0], tags_released[1]);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
