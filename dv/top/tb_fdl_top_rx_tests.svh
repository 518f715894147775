// Receive path at the link rate

// Dense unaligned writes of 64 to 512 bytes with reads mixed in, at full rate
// both ways. The PHY model injects no error here, so every flit must be taken
// the first time: none lost to a full hold buffer, no nak and no replay. The
// link must also carry the 97% of TLP space that the specification asks of
// saturating traffic, which a receiver that drains payload one line a cycle
// cannot sustain.
task automatic test_rx_dense();
  logic [31:0] value;
  bring_up(8);
  set_backpressure(0, 2);
  write_percent = 70;
  max_outstanding[DEV] = 256;
  max_outstanding[HOST] = 256;

  // Reads stay open for a round trip. In one shared budget they soon hold most of it,
  // the write queue of the port runs dry and the link carries NOP flits that the design
  // did not cause.
  budget_by_kind = 1;
  fork
    both_sides(100000, 64, 512, 4);
    begin
      wait_cycles(3000);
      link_mon[DEV].start_window();
      link_mon[HOST].start_window();
      wait_cycles(8000);
      link_mon[DEV].measuring = 0;
      link_mon[HOST].measuring = 0;
      gen_stop[DEV] = 1;
      gen_stop[HOST] = 1;
    end
  join
  drain(60000);

  for (int s = 0; s < 2; s++) begin
    int bad;
    bad = u_phy.delivered_bad[1-s];
    $display("MEASURED dense mix %s->%s: %0.2f%% of TLP space over %0d slots (%0d NOP flits)",
             side_name(1 - s), side_name(s), 100.0 * link_mon[1-s].efficiency(),
             link_mon[1-s].window_slots, link_mon[1-s].window_nop);
    tb_check(link_mon[1-s].efficiency() >= 0.97,
             $sformatf("%s dense mix TLP-space efficiency %0.2f%% below 97%%", side_name(1 - s),
                       100.0 * link_mon[1-s].efficiency()));
    apb_read(s, REG_STAT + 16'(4 * STAT_HOLD_FULL), value);
    tb_check(value == 0, $sformatf("%s lost %0d flits to a full hold buffer", side_name(s), value));
    apb_read(s, REG_STAT + 16'(4 * STAT_FLIT_BAD), value);
    tb_check(value == bad, $sformatf("%s bad flits counter %0d, %0d delivered", side_name(s),
                                     value, bad));
    apb_read(s, REG_STAT + 16'(4 * STAT_GBN_TX), value);
    tb_check(value == 0, $sformatf("%s sent %0d go-back-N naks", side_name(s), value));
    tb_check(link_mon[s].gbn_count == 0 && link_mon[s].snak_count == 0,
             $sformatf("%s flits carried %0d go-back-N and %0d selective naks, %0d bad delivered",
                       side_name(s), link_mon[s].gbn_count, link_mon[s].snak_count, bad));
    tb_check(link_mon[1-s].replay_flits == 0,
             $sformatf("%s spent %0d slots on replays", side_name(1 - s),
                       link_mon[1-s].replay_flits));
  end
endtask
