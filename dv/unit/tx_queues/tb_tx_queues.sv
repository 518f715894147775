// Ordering, integrity, credit and room checks of the transmit queues under random traffic

module tb_tx_queues #(
    parameter int NumFunc = 4
);
  import fdl_pkg::*;
  import fdl_credit_pkg::*;

  localparam int NumMisc = 4;
  localparam int MaxCycles = 200000;
  localparam int RateCycles = 4000;

  // Sources
  localparam int SrcDmaWr = 0;
  localparam int SrcDmaRd = 1;
  localparam int SrcCpl = 2;
  localparam int SrcMisc = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT ports
  logic dma_wr_line_valid, dma_wr_line_ready, dma_wr_hdr_valid, dma_wr_hdr_ready;
  logic [fdl_txq_pkg::POSTED_COUNT_W-1:0] dma_wr_queued[2];
  logic [LINE_W-1:0] dma_wr_line;
  txq_desc_t dma_wr_hdr;
  logic dma_rd_valid, dma_rd_ready;
  txq_desc_t dma_rd;
  logic cpl_line_valid, cpl_line_ready, cpl_hdr_valid, cpl_hdr_ready;
  logic [LINE_W-1:0] cpl_line;
  txq_desc_t cpl_hdr;
  logic [NumMisc-1:0] misc_valid, misc_ready;
  txq_desc_t misc_desc[NumMisc];
  logic [LINE_W-1:0] misc_line[NumMisc];
  logic [1:0] p_valid;
  tx_chunk_t p_chunk[2];
  logic p_ready;
  logic np_valid, np_ready;
  tx_np_tlp_t np_tlp;
  func_vec_t func_in_reset;
  logic link_down;
  logic np_purge_valid;
  logic [TAG_W-1:0] np_purge_tag;
  xlat_tag_t xlat_release[2];
  tx_credit_ok_t tx_ok;
  tx_debit_t debit;
  tx_debit_pool_t debit_pool;
  func_vec_t func_busy;
  stat_vec_t stat;
  func_vec_t [1:0] posted_stall;
  func_vec_t [1:0] posted_listed;
  logic np_done, cpl_share_done, atc_np_done;
  logic [FUNC_W-1:0] np_done_func, cpl_share_done_func;
  logic [1:0] cpl_share_done_units;

  fdl_tx_queues #(
      .NUM_FUNCTIONS(NumFunc)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .dma_wr_line_valid_i(dma_wr_line_valid),
      .dma_wr_line_i      (dma_wr_line),
      .dma_wr_line_ready_o(dma_wr_line_ready),
      .dma_wr_hdr_valid_i (dma_wr_hdr_valid),
      .dma_wr_hdr_i       (dma_wr_hdr),
      .dma_wr_hdr_ready_o (dma_wr_hdr_ready),
      .dma_wr_queued_o    (dma_wr_queued),
      .np_done_o          (np_done),
      .np_done_func_o     (np_done_func),
      .atc_np_done_o      (atc_np_done),
      .dma_rd_valid_i     (dma_rd_valid),
      .dma_rd_i           (dma_rd),
      .dma_rd_ready_o     (dma_rd_ready),
      .cpl_line_valid_i   (cpl_line_valid),
      .cpl_line_i         (cpl_line),
      .cpl_line_ready_o   (cpl_line_ready),
      .cpl_hdr_valid_i    (cpl_hdr_valid),
      .cpl_hdr_i          (cpl_hdr),
      .cpl_hdr_ready_o    (cpl_hdr_ready),
      .cpl_share_done_o   (cpl_share_done),
      .cpl_share_done_func_o(cpl_share_done_func),
      .cpl_share_done_units_o(cpl_share_done_units),
      .misc_valid_i       (misc_valid),
      .misc_desc_i        (misc_desc),
      .misc_line_i        (misc_line),
      .misc_ready_o       (misc_ready),
      .p_valid_o          (p_valid),
      .p_chunk_o          (p_chunk),
      .p_ready_i          (p_ready && !link_down),
      .np_valid_o         (np_valid),
      .np_tlp_o           (np_tlp),
      .np_ready_i         (np_ready && !link_down),
      .func_in_reset_i    (func_in_reset),
      .link_down_i        (link_down),
      .np_purge_valid_o   (np_purge_valid),
      .np_purge_tag_o     (np_purge_tag),
      .xlat_release_o     (xlat_release),
      .tx_ok_i            (tx_ok),
      .debit_o            (debit),
      .debit_pool_i       (debit_pool),
      .func_busy_o        (func_busy),
      .posted_stall_o     (posted_stall),
      .posted_listed_o    (posted_listed),
      .stat_o             (stat)
  );

  // Reference records of every TLP, by id
  typedef enum int {
    Q_STRICT,
    Q_RELAXED,
    Q_NP,
    Q_CPL
  } queue_e;

  typedef struct {
    tlp_hdr_t hdr;
    xlat_tag_t xlat;
    int func;
    int vc;
    queue_e queue;
    int lines;
    longint enq_cycle;
    bit enqueued;
    bit started;
    longint start_cycle;
    bit finished;
    bit droppable;
    bit purge_reported;
    int after_down;
    int down_length;
    longint first_line_cycle;
    bit dma_port;
    bit share;
    int source;
  } tlp_rec_t;

  tlp_rec_t recs[int];
  int next_id = 1;
  longint cycle = 0;
  int errors = 0;
  string test_name;
  int checks = 0;
  int outputs = 0;
  int purges = 0;
  int cpl_while_blocked = 0;
  int two_lane_cycles = 0;
  int link_down_drops = 0;

  // Phase controls
  int load_pct = 60;
  int p_ok_pct = 70;
  int np_ok_pct = 70;
  int ready_pct = 80;
  bit generating = 1'b1;
  bit one_queue = 1'b0;
  bit short_dma_only = 1'b0;
  bit full_line_writes = 1'b0;
  bit misc_writes = 1'b0;
  bit directed_room = 1'b0;
  bit stall_test = 1'b0;
  // Posted credits of each VC set by hand instead of at random, bit 0 for VC 0
  bit p_ok_forced = 1'b0;
  logic [1:0] p_ok_force = 2'b11;
  int misc_writes_taken[2] = '{0, 0};

  // Posted room of one VC: DMA write lines and misc posted TLPs. The message port's
  // completions and each of its own and the translation cache's non-posted TLPs have rooms of
  // their own.
  localparam int PostedCapLines = 248;
  localparam int MiscPostedCap = 8;
  localparam int PostedTotalCapLines = 352;
  localparam int MiscCplCap = 8;
  localparam int MiscNpCap = 32;
  int reset_focus = -1;
  bit line_rate = 1'b0;
  bit store_full = 1'b0;
  bit rate_window = 1'b0;
  int rate_cycles = 0;
  int rate_taken = 0;
  int rate_lines = 0;

  // Translation tags: given with DMA TLPs, seen on the last chunk, released on drops
  int tags_given = 0;
  int tags_delivered = 0;
  int tags_released[4];
  int releases_in_reset = 0;
  int releases_in_link_down = 0;

  // One-cycle link downs so far
  bit link_blips = 1'b0;
  int blips = 0;

  // Link downs of any length. No TLP taken before one may leave after it.
  bit short_link_downs = 1'b0;
  longint last_down_cycle = -1;
  longint down_cycles[$];

  // Link downs of 1 to 8 cycles with TLPs taken in every cycle around their end. A TLP
  // taken after the last cycle of a link down must leave, whatever its queue holds.
  bit link_down_edges = 1'b0;
  int down_length = 0;
  int last_down_length = 0;
  localparam int EdgeOffsets = 4;
  int sent_after_down[4][EdgeOffsets];
  int dropped_at_end[4];
  int begun_across = 0;

  // Reads of one function and VC behind a stream of its writes
  localparam int MaxPassing = 64;
  localparam int MaxReadWait = 128;
  bit reads_behind_writes = 1'b0;
  bit writes_only = 1'b0;
  bit rd_paced = 1'b0;
  bit rd_request = 1'b0;
  bit rival_reads = 1'b0;

  // Non-posted credits of each VC, each debit returned 40 cycles later. The bit is set while
  // four remain, like the credit manager's headroom.
  localparam int NpCredits = 8;
  localparam int NpReturnCycles = 40;
  bit np_credit_model = 1'b0;
  int np_credits[2] = '{NpCredits, NpCredits};
  longint np_returns[2][$];
  int passed_by[int];
  int earlier_left[int];
  longint ready_cycle[int];
  int paced_reads = 0;
  int paced_reads_out = 0;
  int longest_read_wait = 0;
  int most_passing = 0;

  // Picks of one queue on consecutive cycles
  int pc_again_picks = 0;
  int np_again_picks = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  // DMA write lines per VC that the model has taken at the DMA write port and not yet seen
  // start. The queues count a write from its commit until its header is read back, so what
  // they report never exceeds this, also when a misc port sends memory writes. Dropped writes
  // stay in the model, which only loosens the bound.
  int dma_lines_model[2] = '{0, 0};

  // Requests of the DMA read port that the model has seen taken, per function, less those the
  // queues report read back. Every report must have a request of its function behind it, and
  // none may be left once the queues are empty.
  int np_port_held[NumFunc];
  int np_done_seen[NumFunc];

  // Non-posted TLPs of the translation cache's port, held and reported the same way
  int atc_port_held[NumFunc];

  always @(posedge clk) begin
    if (rst_n) begin
      if (misc_valid[MISC_ATC] && misc_ready[MISC_ATC] &&
          tlp_class(misc_desc[MISC_ATC].hdr.tlp_type) == CLASS_NP) begin
        atc_port_held[int'(misc_desc[MISC_ATC].func)]++;
      end
      if (atc_np_done) begin
        if (np_done) fail("a read and a translation request reported done in one cycle");
        if (atc_port_held[int'(np_done_func)] == 0) begin
          fail($sformatf("translation request of function %0d reported done with none queued",
                         np_done_func));
        end else begin
          atc_port_held[int'(np_done_func)]--;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_rd_valid && dma_rd_ready) np_port_held[int'(dma_rd.func)]++;
      if (np_done) begin
        np_done_seen[int'(np_done_func)]++;
        if (np_port_held[int'(np_done_func)] == 0) begin
          fail($sformatf("read request of function %0d reported done with none queued",
                         np_done_func));
        end else begin
          np_port_held[int'(np_done_func)]--;
        end
      end
    end
  end

  // Completion units: the 128-byte lines from the lower address to the last byte of the byte
  // count, at least one and at most three
  function automatic int units_of(tlp_hdr_t hdr);
    info_cpl_t cpl;
    int last_line;
    cpl = info_cpl_t'(hdr.info);
    if (cpl.byte_count == 0) return 1;
    last_line = (int'(cpl.lower_addr) + int'(cpl.byte_count) - 1) / 128;
    return (last_line > 2) ? 3 : last_line + 1;
  endfunction

  // Completions of the completion port and of the configuration and UR ports count in a
  // share. The model keeps those taken and not yet reported, per function and units, and
  // every report must match one of them.
  int share_held[NumFunc][4];
  int share_reports[NumFunc][4];
  int share_taken = 0;
  int share_reported = 0;

  function automatic void note_share(int id);
    if (!recs[id].share) return;
    share_held[recs[id].func][units_of(recs[id].hdr)]++;
    share_taken++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && cpl_share_done) begin
      int func, units;
      func  = int'(cpl_share_done_func);
      units = int'(cpl_share_done_units);
      share_reported++;
      share_reports[func][units]++;
      if (units == 0 || share_held[func][units] == 0) begin
        fail($sformatf("completion of function %0d reported with %0d units, none held", func,
                       units));
      end else begin
        share_held[func][units]--;
      end
    end
  end

  // DMA write lines held per VC, as the queues report them to the DMA bridge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int vc = 0; vc < 2; vc++) begin
        if (int'(dma_wr_queued[vc]) > dma_lines_model[vc]) begin
          fail($sformatf("VC %0d reports %0d DMA write lines held, the model has at most %0d", vc,
                         dma_wr_queued[vc], dma_lines_model[vc]));
        end
      end
      if (int'(dma_wr_queued[0]) > PostedCapLines || int'(dma_wr_queued[1]) > PostedCapLines ||
          int'(dma_wr_queued[0]) + int'(dma_wr_queued[1]) > PostedTotalCapLines) begin
        fail($sformatf("DMA write lines held %0d and %0d", dma_wr_queued[0], dma_wr_queued[1]));
      end
    end
  end

  // Posted stall model. A VC's quiet run counts the cycles in a row without a posted debit of
  // the VC or a link down. A posted TLP counts from its take at a port until its header
  // reaches the packer, so a function and VC with nothing counted has nothing listed, and a
  // VC with nothing counted restarts the design's count. One that a link down or its
  // function's reset met counts for DropCycles after the link down or of the reset, longer
  // than any purge takes. Only the directed test knows a TLP to be listed: there every TLP is
  // in its list ListCycles after its take unless picked, and the posted debits of its VC
  // whose TLPs have not reached the packer yet bound the picked ones.
  localparam int StallCycles = 256;
  localparam int ListCycles = 16;
  localparam int DropCycles = 1024;
  localparam int StallWrites = 40;

  // Slow peer: posted credits for one 512-byte write come back every SlowReturnCycles, and
  // the class is eligible with room for three such writes
  localparam int SlowReturnCycles = 40;
  localparam int SlowWriteLines = 4;
  localparam int SlowOkLines = 3 * SlowWriteLines;
  localparam int SlowWrites = 56;
  localparam int SlowCycles = 1200;

  typedef struct {
    int func;
    int vc;
    longint taken;
    int reset_cycles;
  } stall_tlp_t;

  typedef enum int {
    STALL_ANY,
    STALL_ZERO,
    STALL_ONE
  } stall_expect_e;

  // Cases checked, counted once the bit matched
  typedef enum int {
    CASE_NONE,
    CASE_SET,
    CASE_FIRST,
    CASE_SHORT,
    CASE_FRESH,
    CASE_PICKED,
    CASE_LINK_DOWN,
    CASE_LEFT,
    CASE_BESIDE,
    CASE_SLOW,
    CASE_COUNT
  } stall_case_e;

  stall_tlp_t stall_tlps[int];
  int stall_counted[2][NumFunc];
  longint stall_dropped_until[2][NumFunc];
  int quiet_run[2] = '{0, 0};
  int listed_run[2] = '{0, 0};
  int counted_run[2] = '{0, 0};
  int picks_pending[2] = '{0, 0};
  bit stall_queued_check = 1'b0;
  stall_expect_e stall_expect[2][NumFunc];
  stall_case_e stall_case[2][NumFunc];
  bit stall_was_set[2][NumFunc];
  int stall_ones[2][NumFunc];
  int stall_cases[CASE_COUNT];

  // Slow peer per VC, and what it saw
  bit [1:0] p_slow = 2'b00;
  int slow_credit_lines[2] = '{0, 0};
  int slow_cycles = 0;
  int slow_ok_cycles = 0;
  int slow_picks = 0;
  int slow_longest_quiet = 0;
  int slow_longest_closed = 0;
  int slow_closed = 0;
  int slow_stall_cycles = 0;

  initial begin
    stall_counted = '{default: '{default: 0}};
    stall_dropped_until = '{default: '{default: -1}};
    stall_expect = '{default: '{default: STALL_ZERO}};
    stall_case = '{default: '{default: CASE_NONE}};
    stall_was_set = '{default: '{default: 1'b0}};
    stall_ones = '{default: '{default: 0}};
    stall_cases = '{default: 0};
  end

  function automatic void stall_take(int id);
    if (!(recs[id].queue inside {Q_STRICT, Q_RELAXED})) return;
    // A TLP taken while the link is down is dropped like those before it
    if (link_down) begin
      stall_dropped_until[recs[id].vc][recs[id].func] = cycle + longint'(DropCycles);
      return;
    end
    stall_tlps[id] = '{func: recs[id].func, vc: recs[id].vc, taken: cycle, reset_cycles: 0};
    stall_counted[recs[id].vc][recs[id].func]++;
  endfunction

  function automatic void stall_leave(int id);
    if (!stall_tlps.exists(id)) return;
    stall_counted[stall_tlps[id].vc][stall_tlps[id].func]--;
    stall_tlps.delete(id);
  endfunction

  // Header at the packer: its debit is no longer pending
  function automatic void stall_start(int id);
    if (!stall_tlps.exists(id)) return;
    if (picks_pending[stall_tlps[id].vc] == 0) begin
      fail($sformatf("posted TLP id %0d reached the packer with no debit pending", id));
    end else begin
      picks_pending[stall_tlps[id].vc]--;
    end
    stall_leave(id);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int old[2][NumFunc];
      bit listed[2][NumFunc];
      bit counted[2][NumFunc];
      bit picked[2];
      bit any_set[2];
      stall_expect_e expect_before[2][NumFunc];
      int gone[$];

      // The bits shown now were worked out from the cycle before
      for (int vc = 0; vc < 2; vc++) begin
        for (int func = 0; func < NumFunc; func++) begin
          if (stall_expect[vc][func] != STALL_ANY &&
              posted_stall[vc][func] != (stall_expect[vc][func] == STALL_ONE)) begin
            fail($sformatf("posted stall of function %0d on VC %0d is %0d, expected %0d", func,
                           vc, posted_stall[vc][func], stall_expect[vc][func] == STALL_ONE));
          end else begin
            stall_cases[stall_case[vc][func]]++;
            if (stall_expect[vc][func] == STALL_ONE) stall_ones[vc][func]++;
          end
          expect_before[vc][func] = stall_expect[vc][func];
        end
        if ((posted_stall[vc] >> NumFunc) != '0) begin
          fail($sformatf("posted stall of VC %0d set beyond the functions", vc));
        end
      end

      // Quiet runs and pending debits after the cycle that just ended
      for (int vc = 0; vc < 2; vc++) begin
        picked[vc] = debit.p_valid && int'(debit.p_vc) == vc;
        if (link_down || picked[vc]) quiet_run[vc] = 0;
        else if (quiet_run[vc] < StallCycles) quiet_run[vc]++;
        if (link_down) picks_pending[vc] = 0;
        else if (picked[vc]) picks_pending[vc]++;
      end

      // Counted TLPs. A reset drops its function's TLPs, a link down every one.
      if (func_in_reset != '0) begin
        foreach (stall_tlps[id]) begin
          if (func_in_reset[stall_tlps[id].func]) begin
            stall_tlps[id].reset_cycles++;
            if (stall_tlps[id].reset_cycles >= DropCycles) gone.push_back(id);
          end
        end
        foreach (gone[n]) stall_leave(gone[n]);
      end
      if (link_down) begin
        for (int vc = 0; vc < 2; vc++) begin
          for (int func = 0; func < NumFunc; func++) begin
            if (stall_counted[vc][func] != 0) begin
              stall_dropped_until[vc][func] = cycle + longint'(DropCycles);
            end
            stall_counted[vc][func] = 0;
          end
        end
        stall_tlps.delete();
      end
      old = '{default: '{default: 0}};
      if (stall_queued_check) begin
        foreach (stall_tlps[id]) begin
          if (stall_tlps[id].reset_cycles == 0 &&
              stall_tlps[id].taken <= cycle - longint'(ListCycles)) begin
            old[stall_tlps[id].vc][stall_tlps[id].func]++;
          end
        end
      end
      for (int vc = 0; vc < 2; vc++) begin
        bit any_listed, any_counted;
        any_listed  = 1'b0;
        any_counted = 1'b0;
        for (int func = 0; func < NumFunc; func++) begin
          counted[vc][func] = stall_counted[vc][func] != 0 || cycle < stall_dropped_until[vc][func];
          listed[vc][func]  = old[vc][func] > picks_pending[vc];
          any_listed |= listed[vc][func];
          any_counted |= counted[vc][func];
        end
        if (!any_listed) listed_run[vc] = 0;
        else if (listed_run[vc] < StallCycles) listed_run[vc]++;
        if (!any_counted) counted_run[vc] = 0;
        else if (counted_run[vc] < StallCycles) counted_run[vc]++;
      end

      // Bits for the next cycle
      any_set = '{1'b0, 1'b0};
      for (int vc = 0; vc < 2; vc++) begin
        for (int func = 0; func < NumFunc; func++) begin
          stall_case[vc][func] = CASE_NONE;
          if (quiet_run[vc] < StallCycles || counted_run[vc] < StallCycles ||
              !counted[vc][func]) begin
            stall_expect[vc][func] = STALL_ZERO;
            if (link_down && expect_before[vc][func] == STALL_ONE) begin
              stall_case[vc][func] = CASE_LINK_DOWN;
            end else if (picked[vc] && expect_before[vc][func] == STALL_ONE) begin
              stall_case[vc][func] = CASE_PICKED;
            end else if (listed[vc][func] && p_slow[vc] && listed_run[vc] >= StallCycles) begin
              stall_case[vc][func] = CASE_SLOW;
            end else if (listed[vc][func] && quiet_run[vc] > 0 && quiet_run[vc] < StallCycles) begin
              stall_case[vc][func] = CASE_SHORT;
            end else if (listed[vc][func] && quiet_run[vc] >= StallCycles) begin
              stall_case[vc][func] = CASE_FRESH;
            end
          end else if (listed[vc][func] && listed_run[vc] >= StallCycles) begin
            stall_expect[vc][func] = STALL_ONE;
            stall_case[vc][func] = (expect_before[vc][func] == STALL_ZERO) ? CASE_FIRST : CASE_SET;
            any_set[vc] = 1'b1;
          end else begin
            stall_expect[vc][func] = STALL_ANY;
          end
        end
      end

      // Functions with nothing counted beside a stalled one, or after their own stall
      for (int vc = 0; vc < 2; vc++) begin
        for (int func = 0; func < NumFunc; func++) begin
          if (quiet_run[vc] < StallCycles) stall_was_set[vc][func] = 1'b0;
          if (!counted[vc][func] && stall_case[vc][func] == CASE_NONE &&
              quiet_run[vc] >= StallCycles) begin
            if (stall_was_set[vc][func]) stall_case[vc][func] = CASE_LEFT;
            else if (any_set[vc]) stall_case[vc][func] = CASE_BESIDE;
          end
          if (stall_expect[vc][func] == STALL_ONE) stall_was_set[vc][func] = 1'b1;
        end
      end

      // What the slow peer saw
      if (p_slow[0]) begin
        slow_cycles++;
        if (tx_ok.p_ok[0]) slow_ok_cycles++;
        if (picked[0]) slow_picks++;
        if (slow_picks != 0 && quiet_run[0] > slow_longest_quiet) begin
          slow_longest_quiet = quiet_run[0];
        end
        slow_closed = tx_ok.p_ok[0] ? 0 : slow_closed + 1;
        if (slow_closed > slow_longest_closed) slow_longest_closed = slow_closed;
        if (posted_stall[0] != '0) slow_stall_cycles++;
      end
    end
  end

  function automatic logic [31:0] line_dw(int id, int line, int dw);
    return 32'(id) * 32'h9E37_79B1 ^ (32'(line) << 24) ^ (32'(dw) * 32'h0101_0101);
  endfunction

  function automatic logic [LINE_W-1:0] line_data(int id, int line);
    logic [LINE_W-1:0] data;
    for (int dw = 0; dw < LINE_DW; dw++) data[32*dw+:32] = line_dw(id, line, dw);
    return data;
  endfunction

  // Start DW and payload DWs, from the header fields alone
  function automatic int start_of(tlp_hdr_t hdr);
    info_mem_t mem;
    info_cpl_t cpl;
    mem = info_mem_t'(hdr.info);
    cpl = info_cpl_t'(hdr.info);
    if (hdr.tlp_type == TLP_MWR || hdr.tlp_type == TLP_MRD) return int'(mem.addr_dw) % 32;
    if (hdr.tlp_type == TLP_CPLD) return int'(cpl.lower_addr) / 4;
    return 0;
  endfunction

  function automatic bit has_data(tlp_hdr_t hdr);
    return hdr.tlp_type inside {TLP_MWR, TLP_CPLD, TLP_MSGD, TLP_CFGWR};
  endfunction

  function automatic int lines_of(tlp_hdr_t hdr);
    if (!has_data(hdr)) return 0;
    return (start_of(hdr) + int'(hdr.len_dw) + 31) / 32;
  endfunction

  function automatic tlp_hdr_t with_id(tlp_hdr_t hdr, int id);
    hdr.tag   = TAG_W'(id);
    hdr.gen   = GEN_W'(id >> 10);
    hdr.rsvd0 = 2'(id >> 14);
    hdr.rsvd1 = 2'(id >> 16);
    return hdr;
  endfunction

  function automatic int id_of(tlp_hdr_t hdr);
    return int'({hdr.rsvd1, hdr.rsvd0, hdr.gen, hdr.tag});
  endfunction

  // TLPs not yet started, per function and VC, in enqueue order
  int waiting[NumFunc * 2][$];

  int filled_writes = 0;
  int filled_reads = 0;

  function automatic void note_enqueue(int id);
    if (recs[id].xlat.valid) tags_given++;
    if (short_dma_only && recs[id].queue == Q_STRICT) filled_writes++;
    if (short_dma_only && recs[id].queue == Q_NP) filled_reads++;
    recs[id].enqueued  = 1'b1;
    recs[id].enq_cycle = cycle;
    note_share(id);
    if (recs[id].dma_port) dma_lines_model[recs[id].vc] += recs[id].lines;
    stall_take(id);
    if (!link_down && last_down_cycle >= 0) begin
      recs[id].after_down  = int'(cycle - last_down_cycle - 1);
      recs[id].down_length = (down_length != 0) ? down_length : last_down_length;
    end
    waiting[2*recs[id].func+recs[id].vc].push_back(id);
  endfunction

  // Waiting non-posted TLPs by tag
  int np_tag_owner[int];

  function automatic bit np_tag_busy(int id);
    return np_tag_owner.exists(id % 1024);
  endfunction

  // Taken before the end of the last link down and not finished, or marked by a reset
  function automatic bit may_drop(int id);
    return recs[id].droppable ||
        (recs[id].enqueued && recs[id].enq_cycle <= last_down_cycle && !recs[id].finished);
  endfunction

  // Byte count of a completion with data: its own bytes, less up to three at the end, or
  // more that later completions bring, but never past the third line from the lower address
  function automatic int random_byte_count(int len_dw, int lower_addr);
    int least;
    least = (len_dw * 4 > 3) ? len_dw * 4 - 3 : 1;
    if ($urandom_range(0, 1) == 0) return $urandom_range(least, len_dw * 4);
    return $urandom_range(least, 384 - lower_addr);
  endfunction

  // Random headers per source. Each misc port offers the kinds that its unit sends.
  function automatic tlp_hdr_t make_hdr(int source, int port, inout int func, inout int vc,
                                        output int id);
    tlp_hdr_t  hdr;
    info_mem_t mem;
    info_cpl_t cpl;
    info_cfg_t cfg;
    int offset, kind;
    hdr = '0;
    id  = next_id++;
    if (one_queue) begin
      func = 0;
      vc   = 0;
    end
    // A quarter of the traffic goes to the function in reset, so that some of its tagged
    // TLPs are still queued when the purge reaches them
    if (reset_focus >= 0 && $urandom_range(0, 3) == 0) func = reset_focus;
    hdr.vc = 1'(vc);
    hdr.req_id = 16'(func);
    unique case (source)
      SrcDmaWr: begin
        offset = $urandom_range(0, 127);
        hdr.tlp_type = TLP_MWR;
        hdr.len_dw = LEN_W'($urandom_range(1, 128 - offset));
        if ($urandom_range(0, 3) == 0) hdr.len_dw = LEN_W'(128 - offset);
        if (short_dma_only) begin
          offset = $urandom_range(0, 31);
          hdr.len_dw = LEN_W'($urandom_range(1, 32 - offset));
        end
        if (full_line_writes) begin
          offset = 0;
          hdr.len_dw = LEN_W'(128);
        end
        mem = '0;
        mem.addr_dw = 62'($urandom_range(0, 1000) * 128 + offset);
        hdr.info = 64'(mem);
        hdr.ro = (short_dma_only && !reads_behind_writes) ? 1'b0 : 1'($urandom_range(0, 2) == 0);
      end
      SrcDmaRd: begin
        offset = $urandom_range(0, 63);
        hdr.tlp_type = TLP_MRD;
        hdr.len_dw = LEN_W'($urandom_range(1, 64 - offset));
        mem = '0;
        mem.addr_dw = 62'($urandom_range(0, 1000) * 64 + offset);
        hdr.info = 64'(mem);
      end
      SrcCpl: begin
        cpl = '0;
        if ($urandom_range(0, 4) == 0) begin
          hdr.tlp_type = TLP_CPL;
          cpl.status   = CPL_UR;
        end else begin
          offset = $urandom_range(0, 31);
          hdr.tlp_type = TLP_CPLD;
          hdr.len_dw = LEN_W'($urandom_range(1, 64 - offset));
          cpl.lower_addr = 7'(offset * 4);
          cpl.byte_count = 13'(random_byte_count(int'(hdr.len_dw), offset * 4));
        end
        hdr.info = 64'(cpl);
      end
      default: begin
        unique case (port)
          MISC_CFG: kind = $urandom_range(4, 5);
          MISC_UR:  kind = 4;
          MISC_ATC: kind = ($urandom_range(0, 1) == 0) ? 0 : 7;
          default:  kind = $urandom_range(0, 6);
        endcase
        if (misc_writes) kind = 6;
        cpl  = '0;
        cfg  = '0;
        unique case (kind)
          0: hdr.tlp_type = TLP_MSG;
          1: begin
            hdr.tlp_type = TLP_MSGD;
            hdr.len_dw   = LEN_W'($urandom_range(1, 16));
          end
          2: begin
            hdr.tlp_type = TLP_CFGRD;
            hdr.len_dw   = 1;
          end
          3: begin
            hdr.tlp_type = TLP_CFGWR;
            hdr.len_dw   = 1;
          end
          4: begin
            hdr.tlp_type = TLP_CPL;
            if ($urandom_range(0, 1) == 0) cpl.byte_count = 13'($urandom_range(1, 384));
          end
          5: begin
            offset = $urandom_range(0, 31);
            hdr.tlp_type = TLP_CPLD;
            hdr.len_dw = 1;
            cpl.lower_addr = 7'(offset * 4);
            cpl.byte_count = 13'(random_byte_count(1, offset * 4));
          end
          7: begin
            hdr.tlp_type = TLP_TRANS_REQ;
            mem = '0;
            mem.addr_dw = 62'($urandom_range(0, 1000) * 1024);
            hdr.info = 64'(mem);
          end
          default: begin
            // A memory write of 1 to 16 DWs inside one line, which the message port may offer
            offset = $urandom_range(0, 31);
            hdr.tlp_type = TLP_MWR;
            hdr.len_dw = LEN_W'($urandom_range(1, (32 - offset < 16) ? 32 - offset : 16));
            mem = '0;
            mem.addr_dw = 62'($urandom_range(0, 1000) * 32 + offset);
            hdr.info = 64'(mem);
          end
        endcase
        if (hdr.tlp_type inside {TLP_CPL, TLP_CPLD}) hdr.info = 64'(cpl);
        else if (hdr.tlp_type inside {TLP_CFGRD, TLP_CFGWR}) hdr.info = 64'(cfg);
        hdr.ro = 1'($urandom_range(0, 3) == 0);
      end
    endcase
    // Reads of other functions on the VC of the watched read, through the misc ports that
    // send requests
    if (rival_reads && source == SrcMisc) begin
      func = $urandom_range(1, NumFunc - 1);
      hdr.vc = 1'b0;
      hdr.req_id = 16'(func);
      hdr.tlp_type = TLP_CFGRD;
      hdr.len_dw = 1;
      hdr.info = '0;
    end
    // Non-posted tags come back in purge reports, so no two waiting ones share a tag
    if (hdr.tlp_type inside {TLP_MRD, TLP_CFGRD, TLP_CFGWR, TLP_TRANS_REQ}) begin
      while (np_tag_busy(id)) id = next_id++;
    end
    // Like the DMA bridge, send no new requests for a function in reset
    if (func_in_reset[func] && !(hdr.tlp_type inside {TLP_CPL, TLP_CPLD})) begin
      func = (func + 1) % NumFunc;
      hdr.req_id = 16'(func);
    end
    hdr = with_id(hdr, id);
    return hdr;
  endfunction

  function automatic queue_e queue_of(tlp_hdr_t hdr);
    unique case (hdr.tlp_type)
      TLP_MRD, TLP_CFGRD, TLP_CFGWR, TLP_TRANS_REQ: return Q_NP;
      TLP_CPL, TLP_CPLD: return Q_CPL;
      default: return hdr.ro ? Q_RELAXED : Q_STRICT;
    endcase
  endfunction

  // DMA TLPs carry a random translation tag half of the time
  function automatic xlat_tag_t random_tag(int source);
    xlat_tag_t tag;
    tag = '0;
    if ((source == SrcDmaWr || source == SrcDmaRd) && $urandom_range(0, 1) == 1) begin
      tag.valid = 1'b1;
      tag.epoch = EPOCH_W'($urandom_range(0, 3));
    end
    return tag;
  endfunction

  function automatic void record(int id, tlp_hdr_t hdr, int func, int source);
    tlp_rec_t rec;
    rec.enq_cycle = 0;
    rec.start_cycle = 0;
    rec.enqueued = 0;
    rec.started = 0;
    rec.finished = 0;
    rec.droppable = 0;
    rec.purge_reported = 0;
    rec.after_down = -1;
    rec.first_line_cycle = -1;
    rec.down_length = 0;
    rec.dma_port = 1'b0;
    rec.source = source;
    rec.hdr = hdr;
    rec.xlat = '0;
    rec.func = func;
    rec.vc = int'(hdr.vc);
    rec.queue = queue_of(hdr);
    rec.lines = lines_of(hdr);
    rec.share = rec.queue == Q_CPL &&
        source inside {SrcCpl, SrcMisc + MISC_CFG, SrcMisc + MISC_UR};
    recs[id] = rec;
    if (rec.queue == Q_NP) np_tag_owner[id%1024] = id;
  endfunction

  // Source state
  typedef struct {
    bit busy;
    int id;
    int lines_sent;
  } line_src_t;

  line_src_t wr_src, cpl_src;
  int misc_id[NumMisc];

  // Completion port driven like the AXI manager's output stage: a header FIFO of four and a
  // line FIFO of three. A completion enters with its header beside its first line and adds
  // one line a cycle. Lines are offered on their own, except that the first line of a
  // completion waits while a header without data ahead of its own is not taken.
  localparam int StreamHdrDepth = 4;
  localparam int StreamLineDepth = 3;
  bit cpl_stream = 1'b0;
  bit cpl_held = 1'b0;
  int nodata_behind_held = 0;
  int held_id = 0;
  longint held_commit_cycle = -1;
  int stream_nodata_pct = 35;
  int stream_gap_pct = 20;
  int stream_plan[$];
  int stream_hdrs[$];
  int stream_lines[$];
  int stream_line_index[$];
  int stream_cur = 0;
  int stream_sent = 0;

  // Drive a line source: lines first, header with or after the last line
  typedef struct {
    logic line_valid;
    logic [LINE_W-1:0] line;
    logic hdr_valid;
    txq_desc_t hdr;
  } line_drive_t;

  function automatic line_drive_t line_source_step(int source, inout line_src_t src,
                                                   input line_drive_t now, input logic line_ready,
                                                   input logic hdr_ready);
    line_drive_t next;
    int id, func, vc;
    tlp_hdr_t hdr;
    next = now;
    if (now.hdr_valid && hdr_ready) begin
      recs[src.id].dma_port = source == SrcDmaWr;
      note_enqueue(src.id);
      next.hdr_valid = 1'b0;
      src.busy = 1'b0;
    end
    if (now.line_valid && line_ready) begin
      if (src.lines_sent == 0) recs[src.id].first_line_cycle = cycle;
      src.lines_sent++;
      next.line_valid = 1'b0;
    end
    // Line-rate test: a new one-line write with its header beside its line on every cycle
    if ((line_rate || reads_behind_writes) && source == SrcDmaWr) begin
      if (!src.busy && generating) begin
        func = $urandom_range(0, NumFunc - 1);
        vc   = $urandom_range(0, 1);
        hdr  = make_hdr(source, 0, func, vc, id);
        record(id, hdr, func, source);
        recs[id].xlat = random_tag(source);
        src.busy = 1'b1;
        src.id = id;
        src.lines_sent = 0;
        next.line_valid = 1'b1;
        next.line = line_data(id, 0);
        next.hdr_valid = 1'b1;
        next.hdr = '{xlat: recs[id].xlat, func: FUNC_W'(func), hdr: hdr};
      end
      return next;
    end
    if (!src.busy && generating && (!(short_dma_only || writes_only) || source == SrcDmaWr) &&
        $urandom_range(
            0, 99
        ) < load_pct) begin
      func = $urandom_range(0, NumFunc - 1);
      vc   = $urandom_range(0, 1);
      hdr  = make_hdr(source, 0, func, vc, id);
      record(id, hdr, func, source);
      recs[id].xlat = random_tag(source);
      src.busy = 1'b1;
      src.id = id;
      src.lines_sent = 0;
      next.hdr = '{xlat: recs[id].xlat, func: FUNC_W'(func), hdr: hdr};
    end
    if (src.busy && !next.hdr_valid) begin
      if (src.lines_sent < recs[src.id].lines) begin
        if (!next.line_valid && $urandom_range(0, 99) < 85) begin
          next.line_valid = 1'b1;
          next.line = line_data(src.id, src.lines_sent);
        end
        if (src.lines_sent == recs[src.id].lines - 1 && next.line_valid && $urandom_range(
                0, 1
            ) == 0) begin
          next.hdr_valid = 1'b1;
        end
      end else if (!now.hdr_valid) begin
        next.hdr_valid = 1'b1;
      end
    end
    return next;
  endfunction

  // One cycle of the streamed completion port: takes, then at most one new line or header
  // into the FIFOs, which the port offers from the next cycle
  function automatic void cpl_stream_step();
    int id, func, vc;
    tlp_hdr_t hdr;
    info_cpl_t cpl;
    if (cpl_hdr_valid && cpl_hdr_ready) begin
      note_enqueue(stream_hdrs.pop_front());
    end
    if (cpl_line_valid && cpl_line_ready) begin
      id = stream_lines.pop_front();
      if (stream_line_index.pop_front() == 0) recs[id].first_line_cycle = cycle;
    end

    // Random completions, some of them without data like a UR or CA answer
    if (generating && !(short_dma_only || writes_only) && stream_plan.size() < 2 &&
        $urandom_range(0, 99) < load_pct) begin
      func = $urandom_range(0, NumFunc - 1);
      vc   = $urandom_range(0, 1);
      hdr  = make_hdr(SrcCpl, 0, func, vc, id);
      if ($urandom_range(0, 99) < stream_nodata_pct) begin
        cpl = '0;
        cpl.status = ($urandom_range(0, 1) == 0) ? CPL_UR : CPL_CA;
        cpl.byte_count = 13'($urandom_range(1, 384));
        hdr.tlp_type = TLP_CPL;
        hdr.len_dw = '0;
        hdr.info = 64'(cpl);
      end
      record(id, hdr, func, SrcCpl);
      stream_plan.push_back(id);
    end

    if (stream_cur == 0 && stream_plan.size() != 0 && stream_hdrs.size() < StreamHdrDepth &&
        (recs[stream_plan[0]].lines == 0 || stream_lines.size() < StreamLineDepth) &&
        $urandom_range(0, 99) >= stream_gap_pct) begin
      stream_cur  = stream_plan.pop_front();
      stream_sent = 0;
      stream_hdrs.push_back(stream_cur);
      if (recs[stream_cur].lines == 0) stream_cur = 0;
      else begin
        stream_lines.push_back(stream_cur);
        stream_line_index.push_back(0);
        stream_sent = 1;
      end
    end else if (stream_cur != 0 && stream_lines.size() < StreamLineDepth) begin
      stream_lines.push_back(stream_cur);
      stream_line_index.push_back(stream_sent);
      stream_sent++;
    end
    if (stream_cur != 0 && stream_sent == recs[stream_cur].lines) stream_cur = 0;
  endfunction

  // The corner: a header without data on offer with a later line waiting behind it, while
  // the completion header register holds all the lines of its header and its commit
  // register stays full
  always @(posedge clk) begin
    if (rst_n && cpl_stream && cpl_hdr_valid && lines_of(cpl_hdr.hdr) == 0 &&
        stream_lines.size() != 0 &&
        dut.u_input.hdr_valid_q[1] && dut.u_input.gathered_q[1] == dut.u_input.hdr_lines_q[1] &&
        dut.u_input.commit_valid_q[1] && !dut.u_input.hdr_commit[1]) begin
      nodata_behind_held++;
    end
    if (rst_n && held_id != 0 && dut.u_input.hdr_commit[1] &&
        id_of(dut.u_input.commit_desc_q[1].hdr) == held_id) begin
      held_commit_cycle = cycle;
    end
  end


  function automatic bit stream_line_owned();
    if (stream_lines.size() == 0) return 1'b0;
    if (stream_line_index[0] != 0 || recs[stream_lines[0]].enqueued) return 1'b1;
    foreach (stream_hdrs[n]) begin
      if (stream_hdrs[n] == stream_lines[0]) break;
      if (recs[stream_hdrs[n]].lines == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit stream_busy();
    return stream_plan.size() != 0 || stream_hdrs.size() != 0 || stream_lines.size() != 0 ||
        stream_cur != 0;
  endfunction

  // Stimulus
  always @(posedge clk) begin
    if (rst_n) begin
      int id, func, vc;
      tlp_hdr_t hdr;
      logic [1:0] p_ok_random, p_ok_next;
      line_drive_t wr_next, cpl_next;
      line_src_t wr_state, cpl_state;
      // The source state goes through locals because Verilator lost the write-back of an
      // inout argument that names the module's own variable in some builds
      wr_state = wr_src;
      wr_next = line_source_step(
        SrcDmaWr,
        wr_state,
        '{dma_wr_line_valid, dma_wr_line, dma_wr_hdr_valid, dma_wr_hdr},
        dma_wr_line_ready,
        dma_wr_hdr_ready
      );
      wr_src = wr_state;
      dma_wr_line_valid <= wr_next.line_valid;
      dma_wr_line <= wr_next.line;
      dma_wr_hdr_valid <= wr_next.hdr_valid;
      dma_wr_hdr <= wr_next.hdr;
      if (cpl_stream) begin
        cpl_stream_step();
        cpl_hdr_valid <= stream_hdrs.size() != 0;
        if (stream_hdrs.size() != 0) begin
          cpl_hdr <= '{
              xlat: '0,
              func: FUNC_W'(recs[stream_hdrs[0]].func),
              hdr: recs[stream_hdrs[0]].hdr
          };
        end
        cpl_line_valid <= stream_line_owned();
        if (stream_lines.size() != 0) begin
          cpl_line <= line_data(stream_lines[0], stream_line_index[0]);
        end
      end else begin
        cpl_state = cpl_src;
        cpl_next = line_source_step(
          SrcCpl,
          cpl_state,
          '{cpl_line_valid, cpl_line, cpl_hdr_valid, cpl_hdr},
          cpl_line_ready,
          cpl_hdr_ready
        );
        cpl_src = cpl_state;
        cpl_line_valid <= cpl_next.line_valid;
        cpl_line <= cpl_next.line;
        cpl_hdr_valid <= cpl_next.hdr_valid;
        cpl_hdr <= cpl_next.hdr;
      end

      // Reads
      if (dma_rd_valid && dma_rd_ready) begin
        note_enqueue(id_of(dma_rd.hdr));
      end
      if ((!dma_rd_valid || dma_rd_ready) && generating && !store_full &&
          (rd_paced ? rd_request : $urandom_range(0, 99) < load_pct)) begin
        rd_request = 1'b0;
        func = $urandom_range(0, NumFunc - 1);
        vc   = $urandom_range(0, 1);
        hdr  = make_hdr(SrcDmaRd, 0, func, vc, id);
        record(id, hdr, func, SrcDmaRd);
        recs[id].xlat = random_tag(SrcDmaRd);
        dma_rd_valid <= 1'b1;
        dma_rd <= '{xlat: recs[id].xlat, func: FUNC_W'(func), hdr: hdr};
      end else if (dma_rd_valid && dma_rd_ready) begin
        dma_rd_valid <= 1'b0;
      end

      // Misc ports
      for (int port = 0; port < NumMisc; port++) begin
        if (misc_valid[port] && misc_ready[port]) begin
          note_enqueue(misc_id[port]);
          if (misc_desc[port].hdr.tlp_type == TLP_MWR) misc_writes_taken[misc_desc[port].hdr.vc]++;
        end
        if ((!misc_valid[port] || misc_ready[port]) && generating &&
            ((!short_dma_only && !writes_only) ||
             (rival_reads && (port == MISC_MSG || port == MISC_ATC))) &&
            $urandom_range(
                0, 99
            ) < load_pct / 4) begin
          func = $urandom_range(0, NumFunc - 1);
          vc   = $urandom_range(0, 1);
          hdr  = make_hdr(SrcMisc, port, func, vc, id);
          record(id, hdr, func, SrcMisc + port);
          misc_id[port] = id;
          misc_valid[port] <= 1'b1;
          misc_desc[port]  <= '{xlat: '0, func: FUNC_W'(func), hdr: hdr};
          misc_line[port]  <= line_data(id, 0);
        end else if (misc_valid[port] && misc_ready[port]) begin
          misc_valid[port] <= 1'b0;
        end
      end

      // Credits, packer readiness and the credit pool answer
      p_ok_random = {1'($urandom_range(0, 99) < p_ok_pct), 1'($urandom_range(0, 99) < p_ok_pct)};
      p_ok_next = p_ok_forced ? p_ok_force : p_ok_random;
      for (int vc = 0; vc < 2; vc++) begin
        if (!p_slow[vc]) continue;
        if (debit.p_valid && int'(debit.p_vc) == vc) slow_credit_lines[vc] -= int'(debit.p_lines);
        if (cycle % longint'(SlowReturnCycles) == 0) slow_credit_lines[vc] += SlowWriteLines;
        p_ok_next[vc] = slow_credit_lines[vc] >= SlowOkLines;
      end
      tx_ok.p_ok <= p_ok_next;
      if (np_credit_model) begin
        for (int vc = 0; vc < 2; vc++) begin
          while (np_returns[vc].size() != 0 && np_returns[vc][0] <= cycle) begin
            void'(np_returns[vc].pop_front());
            np_credits[vc]++;
          end
        end
        if (debit.np_valid) begin
          np_credits[debit.np_vc]--;
          np_returns[debit.np_vc].push_back(cycle + longint'(NpReturnCycles));
        end
        tx_ok.np_ok <= {1'(np_credits[1] >= 4), 1'(np_credits[0] >= 4)};
      end else begin
        tx_ok.np_ok <= {1'($urandom_range(0, 99) < np_ok_pct),
                        1'($urandom_range(0, 99) < np_ok_pct)};
      end
      tx_ok.cpl_ok <= !link_down;
      debit_pool <= '{p_shared: 1'($urandom_range(0, 1)), np_shared: 1'($urandom_range(0, 1))};
      p_ready <= $urandom_range(0, 99) < ready_pct;
      np_ready <= $urandom_range(0, 99) < ready_pct;
    end
  end

  always @(posedge clk) begin
    if (rst_n && link_down) begin
      last_down_cycle = cycle;
      down_cycles.push_back(cycle);
      down_length++;
    end else if (down_length != 0) begin
      last_down_length = down_length;
      down_length = 0;
    end
  end

  // Reads to watch are noted as they are taken
  always @(posedge clk) begin
    if (rst_n && reads_behind_writes && dma_rd_valid && dma_rd_ready) begin
      int read, earlier;
      read = id_of(dma_rd.hdr);
      earlier = 0;
      foreach (recs[other]) begin
        if (recs[other].enqueued && !recs[other].started && recs[other].enq_cycle < cycle &&
            recs[other].queue inside {Q_STRICT, Q_RELAXED} && recs[other].func == 0 &&
            recs[other].vc == 0) begin
          earlier++;
        end
      end
      passed_by[read] = 0;
      earlier_left[read] = earlier;
      ready_cycle[read] = cycle;
      paced_reads++;
    end
  end

  // Function resets and link down make queued TLPs droppable
  int reset_hold[NumFunc];
  int link_hold = 0;
  always @(posedge clk) begin
    for (int func = 0; func < NumFunc; func++) begin
      if (func_in_reset[func] || reset_hold[func] > 0) begin
        foreach (recs[id]) begin
          if (recs[id].func == func && recs[id].queue != Q_CPL && !recs[id].started) begin
            recs[id].droppable = 1'b1;
          end
        end
      end
      if (func_in_reset[func]) reset_hold[func] = 4;
      else if (reset_hold[func] > 0) reset_hold[func]--;
    end
    if (link_down_edges) begin
      if (link_down) begin
        foreach (recs[id]) begin
          if (recs[id].enqueued && !recs[id].finished) recs[id].droppable = 1'b1;
        end
      end
    end else if (link_down || link_hold > 0) begin
      foreach (recs[id]) begin
        if (!recs[id].started || !recs[id].finished) recs[id].droppable = 1'b1;
      end
    end
    if (link_down) link_hold = 4;
    else if (link_hold > 0) link_hold--;
  end

  // Credits: a pick needs its eligible bit, and the pool two cycles after the debit
  // becomes the sh bit of the TLP
  tx_credit_ok_t tx_ok_prev, tx_ok_before;
  typedef struct {
    int lines;
    bit shared;
  } debit_rec_t;
  debit_rec_t p_debits[$], np_debits[$];
  tx_debit_t debit_pipe[2];

  always @(posedge clk) begin
    if (rst_n) begin
      // The scheduler registers the eligible bits with its order checks, so a pick follows
      // the bits of the cycle before it
      if (debit.p_valid && !tx_ok_before.p_ok[debit.p_vc]) fail("posted pick without credit");
      if (debit.np_valid && !tx_ok_before.np_ok[debit.np_vc]) begin
        fail("non-posted pick without credit");
      end
      if (debit_pipe[1].p_valid) begin
        p_debits.push_back('{lines: int'(debit_pipe[1].p_lines), shared: debit_pool.p_shared});
      end
      if (debit_pipe[1].np_valid) begin
        np_debits.push_back('{lines: int'(debit_pipe[1].np_lines), shared: debit_pool.np_shared});
      end
      // A link down starts the credits again, so debits taken before it are forgotten
      if (link_down) begin
        p_debits.delete();
        np_debits.delete();
        if (debit.p_valid || debit.np_valid) fail("debit taken while the link is down");
        debit_pipe[1] <= '0;
        debit_pipe[0] <= '0;
      end else begin
        debit_pipe[1] <= debit_pipe[0];
        debit_pipe[0] <= debit;
      end
      tx_ok_prev <= tx_ok;
      tx_ok_before <= tx_ok_prev;
    end
  end

  // Order: nothing earlier that this TLP may not pass is still waiting
  function automatic void check_order(int id);
    tlp_rec_t rec;
    int list[$];
    int kept[$];
    rec  = recs[id];
    list = waiting[2*rec.func+rec.vc];
    foreach (list[n]) begin
      tlp_rec_t earlier;
      bit blocks;
      int other;
      other   = list[n];
      earlier = recs[other];
      if (may_drop(other) || earlier.purge_reported ||
          (earlier.started && earlier.start_cycle < cycle)) begin
        continue;
      end
      kept.push_back(other);
      if (other == id || earlier.enq_cycle >= rec.enq_cycle) continue;
      unique case (rec.queue)
        Q_STRICT: blocks = earlier.queue inside {Q_STRICT, Q_RELAXED};
        Q_RELAXED: blocks = earlier.queue == Q_RELAXED;
        Q_NP: blocks = earlier.queue inside {Q_STRICT, Q_RELAXED, Q_NP};
        default: blocks = earlier.queue inside {Q_STRICT, Q_RELAXED, Q_CPL};
      endcase
      if (blocks && !(earlier.started && rec.queue != Q_NP)) begin
        fail($sformatf(
             "id %0d (queue %0d) passed earlier id %0d (queue %0d)",
             id,
             rec.queue,
             other,
             earlier.queue
             ));
      end
    end
    waiting[2*rec.func+rec.vc] = kept;
    checks++;
  endfunction

  function automatic void check_start(int id, tlp_hdr_t seen, bit lane_np);
    tlp_hdr_t   expected;
    debit_rec_t debit_seen;
    if (!recs.exists(id) || !recs[id].enqueued) begin
      fail($sformatf("unknown TLP id %0d", id));
      return;
    end
    if (recs[id].started) fail($sformatf("TLP id %0d sent twice", id));
    if (recs[id].purge_reported) fail($sformatf("TLP id %0d sent after its purge", id));
    if (lane_np != (recs[id].queue == Q_NP)) fail($sformatf("TLP id %0d on the wrong lane", id));
    expected = recs[id].hdr;
    expected.sh = seen.sh;
    if (seen != expected) fail($sformatf("TLP id %0d header changed", id));
    if (recs[id].enq_cycle <= last_down_cycle) begin
      fail($sformatf(
           "TLP id %0d taken in cycle %0d left after the link down of cycle %0d",
           id,
           recs[id].enq_cycle,
           last_down_cycle
           ));
    end
    if (recs[id].queue == Q_CPL) begin
      if (seen.sh) fail($sformatf("completion id %0d marked shared", id));
    end else begin
      if (lane_np ? np_debits.size() == 0 : p_debits.size() == 0) begin
        fail($sformatf("TLP id %0d sent without a debit", id));
      end else begin
        debit_seen = lane_np ? np_debits.pop_front() : p_debits.pop_front();
        if (debit_seen.lines != recs[id].lines) begin
          fail($sformatf(
               "TLP id %0d debit lines %0d expected %0d", id, debit_seen.lines, recs[id].lines));
        end
        if (debit_seen.shared != seen.sh) fail($sformatf("TLP id %0d sh bit", id));
      end
    end
    check_order(id);
    stall_start(id);
    if (reads_behind_writes) note_passing(id);
    if (lane_np) np_tag_owner.delete(id % 1024);
    recs[id].started = 1'b1;
    recs[id].start_cycle = cycle;
    if (recs[id].dma_port) dma_lines_model[recs[id].vc] -= recs[id].lines;
    outputs++;
  endfunction

  // A read waits for the posted TLPs of its function and VC taken before it. Once these have
  // started, count the later ones that start before it and the cycles it still waits.
  function automatic void note_passing(int id);
    int wait_cycles;
    int max_passing;
    // Writes may pass a read that waits for returned credits, one a cycle at most
    max_passing = np_credit_model ? MaxReadWait : MaxPassing;
    if (recs[id].queue == Q_NP) begin
      if (!ready_cycle.exists(id)) return;
      if (earlier_left[id] == 0) begin
        wait_cycles = int'(cycle - ready_cycle[id]);
        if (wait_cycles > longest_read_wait) longest_read_wait = wait_cycles;
        if (wait_cycles > MaxReadWait) begin
          fail($sformatf("read id %0d waited %0d cycles after the writes before it", id,
                         wait_cycles));
        end
      end
      passed_by.delete(id);
      paced_reads_out++;
      return;
    end
    foreach (passed_by[read]) begin
      if (recs[read].func != recs[id].func || recs[read].vc != recs[id].vc) continue;
      if (recs[id].enq_cycle < recs[read].enq_cycle) begin
        earlier_left[read]--;
        if (earlier_left[read] == 0) ready_cycle[read] = cycle;
      end else if (earlier_left[read] == 0 && recs[id].enq_cycle > recs[read].enq_cycle) begin
        passed_by[read]++;
        if (passed_by[read] > most_passing) most_passing = passed_by[read];
        if (passed_by[read] == max_passing + 1) begin
          fail($sformatf("read id %0d passed by more than %0d later writes", read, max_passing));
        end
      end
    end
  endfunction

  // The tag rides on the last chunk of its TLP only
  function automatic void check_tag(int id, xlat_tag_t seen, bit last);
    xlat_tag_t expected;
    if (!recs.exists(id)) return;
    expected = last ? recs[id].xlat : '0;
    if (seen != expected) begin
      fail($sformatf("TLP id %0d carries tag %0h, expected %0h", id, seen, expected));
    end
    if (last && seen.valid) tags_delivered++;
  endfunction

  // A released tag belongs to a dropped TLP, so per epoch the releases never outnumber the
  // droppable TLPs with that tag that did not finish
  function automatic int unfinished_tags(int epoch, bit droppable_only);
    int count;
    count = 0;
    foreach (recs[id]) begin
      if (recs[id].enqueued && recs[id].xlat.valid && int'(recs[id].xlat.epoch) == epoch &&
          !recs[id].finished && (may_drop(id) || !droppable_only)) begin
        count++;
      end
    end
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (xlat_release[1].valid && !xlat_release[0].valid) fail("tag release 1 without 0");
      for (int slot = 0; slot < 2; slot++) begin
        if (xlat_release[slot].valid) begin
          int epoch;
          epoch = int'(xlat_release[slot].epoch);
          tags_released[epoch]++;
          if (link_down || link_hold > 0) releases_in_link_down++;
          else releases_in_reset++;
          if (tags_released[epoch] > unfinished_tags(epoch, 1'b1)) begin
            fail($sformatf("tag of epoch %0d released with no dropped TLP behind it", epoch));
          end
        end
      end
    end
  end

  // Picks of the queue picked in the cycle before
  logic prev_pc_valid, prev_np_valid;
  logic [fdl_txq_pkg::FV_W-1:0] prev_pc_fv, prev_np_fv;
  txq_class_e prev_pc_class;
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_sched.pc_pick_q.valid && prev_pc_valid && dut.u_sched.pc_pick_q.fv == prev_pc_fv &&
          dut.u_sched.pc_pick_q.qclass == prev_pc_class) begin
        pc_again_picks++;
      end
      if (dut.u_sched.np_pick_q.valid && prev_np_valid &&
          dut.u_sched.np_pick_q.fv == prev_np_fv) begin
        np_again_picks++;
      end
    end
    prev_pc_valid <= rst_n && dut.u_sched.pc_pick_q.valid;
    prev_pc_fv <= dut.u_sched.pc_pick_q.fv;
    prev_pc_class <= dut.u_sched.pc_pick_q.qclass;
    prev_np_valid <= rst_n && dut.u_sched.np_pick_q.valid;
    prev_np_fv <= dut.u_sched.np_pick_q.fv;
  end

  // Chunk stream. The packer takes nothing while the link is down, and the streamer
  // drains for two cycles after the link down starts.
  int cur_id = 0;
  logic [1:0] link_down_before = '0;
  always @(posedge clk) link_down_before <= {link_down_before[0], link_down};
  int cur_chunk = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (p_valid == 2'b10) fail("chunk 1 valid without chunk 0");
      if (stat[STAT_DROP_LINKDOWN]) begin
        if (down_cycles.size() == 0) fail("link-down drop counted before any link down");
        link_down_drops++;
      end
      if (p_ready && !link_down) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (p_valid[slot]) begin
            tx_chunk_t chunk;
            chunk = p_chunk[slot];
            if (cur_id == 0) begin
              tlp_hdr_t hdr;
              hdr = tlp_hdr_t'(chunk.data[TLP_HDR_W-1:0]);
              if (!chunk.sop || chunk.start_dw != 0 || chunk.dw_count != 4) begin
                fail("TLP does not start with a header chunk");
              end
              if (chunk.data[LINE_W-1:TLP_HDR_W] != '0) fail("header chunk carries data");
              check_start(id_of(hdr), hdr, 1'b0);
              if (recs.exists(
                      id_of(hdr)
                  ) && recs[id_of(
                      hdr
                  )].queue == Q_CPL && (tx_ok_prev.p_ok == '0 && tx_ok_prev.np_ok == '0)) begin
                cpl_while_blocked++;
              end
              if (chunk.eop != (lines_of(hdr) == 0)) fail("header eop");
              check_tag(id_of(hdr), chunk.xlat, chunk.eop);
              if (lines_of(hdr) != 0 && !chunk.eop) begin
                cur_id = id_of(hdr);
                cur_chunk = 1;
              end else if (recs.exists(id_of(hdr))) begin
                recs[id_of(hdr)].finished = 1'b1;
              end
            end else begin
              tlp_rec_t rec;
              int first, count, total;
              rec   = recs[cur_id];
              first = start_of(rec.hdr);
              total = int'(rec.hdr.len_dw);
              if (cur_chunk == 1) count = (first + total > 32) ? 32 - first : total;
              else if (cur_chunk == rec.lines) count = (first + total - 1) % 32 + 1;
              else count = 32;
              if (chunk.sop) fail($sformatf("TLP id %0d cut short", cur_id));
              if (int'(chunk.start_dw) != ((cur_chunk == 1) ? first : 0)) begin
                fail($sformatf("TLP id %0d line %0d start", cur_id, cur_chunk));
              end
              if (int'(chunk.dw_count) != count) begin
                fail($sformatf(
                     "TLP id %0d line %0d count %0d expected %0d",
                     cur_id,
                     cur_chunk,
                     chunk.dw_count,
                     count
                     ));
              end
              if (chunk.data != line_data(cur_id, cur_chunk - 1)) begin
                fail($sformatf("TLP id %0d line %0d data", cur_id, cur_chunk));
              end
              if (chunk.eop != (cur_chunk == rec.lines)) fail("line eop");
              check_tag(cur_id, chunk.xlat, chunk.eop);
              if (chunk.eop) begin
                recs[cur_id].finished = 1'b1;
                cur_id = 0;
              end else begin
                cur_chunk++;
              end
            end
          end
        end
      end
      if (link_down) cur_id = 0;
    end
  end

  // Non-posted lane and purge reports
  always @(posedge clk) begin
    if (rst_n) begin
      if (np_valid && np_ready && !link_down) begin
        check_start(id_of(np_tlp.hdr), np_tlp.hdr, 1'b1);
        check_tag(id_of(np_tlp.hdr), np_tlp.xlat, 1'b1);
        if (np_tlp.hdr.tlp_type == TLP_CFGWR && np_tlp.data != line_dw(
                id_of(np_tlp.hdr), 0, 0
            )) begin
          fail("configuration write data");
        end
        recs[id_of(np_tlp.hdr)].finished = 1'b1;
        if (p_valid != '0 && p_ready) two_lane_cycles++;
      end
      if (np_purge_valid) begin
        int found;
        if (!np_tag_owner.exists(int'(np_purge_tag))) begin
          fail($sformatf("purge of unknown tag %0d", np_purge_tag));
        end else begin
          found = np_tag_owner[int'(np_purge_tag)];
          if (!recs[found].enqueued) fail($sformatf("TLP id %0d purged before enqueue", found));
          if (!may_drop(found) && !(link_down && recs[found].enq_cycle <= cycle)) begin
            fail($sformatf("TLP id %0d purged while live", found));
          end
          recs[found].purge_reported = 1'b1;
          np_tag_owner.delete(int'(np_purge_tag));
          purges++;
        end
      end
    end
  end

  // Line-rate window: every cycle should take one write, header and line together
  always @(posedge clk) begin
    if (rst_n && rate_window) begin
      rate_cycles++;
      if (dma_wr_hdr_valid && dma_wr_hdr_ready) rate_taken++;
      if (dma_wr_line_valid && dma_wr_line_ready) rate_lines++;
    end
  end

  // Sequence of the test
  task automatic run_phase(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic pulse_link_down(int cycles);
    @(negedge clk);
    link_down = 1'b1;
    repeat (cycles) @(negedge clk);
    link_down = 1'b0;
  endtask

  // Sixteen paced reads, one every 400 cycles, while the writes stream
  task automatic run_paced_reads();
    for (int n = 0; n < 16; n++) begin
      run_phase(400);
      rd_request = 1'b1;
    end
    run_phase(400);
  endtask

  task automatic check_paced_reads();
    if (paced_reads < 16) fail($sformatf("only %0d reads taken", paced_reads));
    if (paced_reads_out < paced_reads / 2) begin
      fail($sformatf("%0d of %0d reads left while the writes went on", paced_reads_out,
                     paced_reads));
    end
    foreach (passed_by[read]) begin
      if (earlier_left[read] == 0 && cycle - ready_cycle[read] > longint'(MaxReadWait)) begin
        fail($sformatf("read id %0d still waits %0d cycles after the writes before it", read,
                       cycle - ready_cycle[read]));
      end
    end
  endtask

  // Directed offers, made between clock edges while the random sources are off
  typedef struct {
    int port;
    int func;
    int dws;
    int lower_addr;
    int byte_count;
  } cpl_case_t;

  function automatic tlp_hdr_t directed_hdr(tlp_type_e tlp_type, int func, int vc);
    tlp_hdr_t hdr;
    int id;
    hdr = '0;
    id  = next_id++;
    if (tlp_type inside {TLP_MRD, TLP_CFGRD, TLP_CFGWR, TLP_TRANS_REQ}) begin
      while (np_tag_busy(id)) id = next_id++;
    end
    hdr.tlp_type = tlp_type;
    hdr.vc = 1'(vc);
    hdr.req_id = 16'(func);
    if (tlp_type inside {TLP_MRD, TLP_CFGRD}) hdr.len_dw = 1;
    return with_id(hdr, id);
  endfunction

  // A completion with data from lower_addr when dws is not zero, and without otherwise
  function automatic tlp_hdr_t directed_cpl(int func, int vc, int dws, int lower_addr,
                                            int byte_count);
    tlp_hdr_t  hdr;
    info_cpl_t cpl;
    hdr = directed_hdr((dws == 0) ? TLP_CPL : TLP_CPLD, func, vc);
    cpl = '0;
    cpl.lower_addr = 7'(lower_addr);
    cpl.byte_count = 13'(byte_count);
    hdr.len_dw = LEN_W'(dws);
    hdr.info = 64'(cpl);
    return hdr;
  endfunction

  task automatic offer_misc(int port, tlp_hdr_t hdr, int func);
    record(id_of(hdr), hdr, func, SrcMisc + port);
    misc_id[port] = id_of(hdr);
    misc_desc[port] = '{xlat: '0, func: FUNC_W'(func), hdr: hdr};
    misc_line[port] = line_data(id_of(hdr), 0);
    misc_valid[port] = 1'b1;
  endtask

  task automatic offer_cpl(tlp_hdr_t hdr, int func);
    record(id_of(hdr), hdr, func, SrcCpl);
    cpl_src.busy = 1'b1;
    cpl_src.id = id_of(hdr);
    cpl_src.lines_sent = 0;
    cpl_hdr = '{xlat: '0, func: FUNC_W'(func), hdr: hdr};
  endtask

  // A completion for the streamed port: lines of data from lower address 0, or none with
  // CA status
  function automatic int stream_cpl(int func, int vc, int lines);
    tlp_hdr_t  hdr;
    info_cpl_t cpl;
    hdr = directed_cpl(func, vc, 32 * lines, 0, 128 * lines);
    if (lines == 0) begin
      cpl = info_cpl_t'(hdr.info);
      cpl.status = CPL_CA;
      hdr.info = 64'(cpl);
    end
    record(id_of(hdr), hdr, func, SrcCpl);
    stream_plan.push_back(id_of(hdr));
    return id_of(hdr);
  endfunction

  task automatic offer_read(int func, int vc);
    tlp_hdr_t hdr;
    hdr = directed_hdr(TLP_MRD, func, vc);
    record(id_of(hdr), hdr, func, SrcDmaRd);
    dma_rd = '{xlat: '0, func: FUNC_W'(func), hdr: hdr};
    dma_rd_valid = 1'b1;
  endtask

  // A memory write on the DMA write port, once the write before it is taken
  task automatic offer_write(int func, int vc, bit relaxed, int len_dw = 8);
    tlp_hdr_t  hdr;
    info_mem_t mem;
    while (wr_src.busy) @(negedge clk);
    hdr = directed_hdr(TLP_MWR, func, vc);
    mem = '0;
    mem.addr_dw = 62'(func * 1024);
    hdr.info = 64'(mem);
    hdr.len_dw = LEN_W'(len_dw);
    hdr.ro = relaxed;
    record(id_of(hdr), hdr, func, SrcDmaWr);
    wr_src.busy = 1'b1;
    wr_src.id = id_of(hdr);
    wr_src.lines_sent = 0;
    dma_wr_hdr = '{xlat: '0, func: FUNC_W'(func), hdr: hdr};
  endtask

  task automatic expect_stall(int vc, int func, bit expected, string when);
    if (posted_stall[vc][func] != expected) begin
      fail($sformatf("%s: posted stall of function %0d on VC %0d is %0d, expected %0d", when,
                     func, vc, posted_stall[vc][func], expected));
    end
  endtask

  // Wait until every directed offer is taken
  task automatic wait_taken(string what);
    int waited;
    waited = 0;
    while ((misc_valid != '0 || cpl_src.busy || dma_rd_valid) && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (misc_valid != '0 || cpl_src.busy || dma_rd_valid) fail($sformatf("%s not taken", what));
  endtask

  // Offer TLPs of one type on a misc port, each once the one before is taken, until one
  // waits 50 cycles. That one stays on offer.
  task automatic fill_misc(int port, tlp_type_e tlp_type, int func, int vc, output int taken);
    int waited;
    taken  = 0;
    waited = 0;
    @(negedge clk);
    offer_misc(port, directed_hdr(tlp_type, func, vc), func);
    while (waited < 50) begin
      @(negedge clk);
      if (!misc_valid[port]) begin
        taken++;
        waited = 0;
        offer_misc(port, directed_hdr(tlp_type, func, vc), func);
      end else begin
        waited++;
      end
    end
  endtask

  // Reports of completions of one function with a number of units, and reports in all, over
  // a number of cycles
  task automatic expect_share_reports(int func, int units, int expected, int cycles,
                                      string what);
    int first, first_total;
    first = share_reports[func][units];
    first_total = share_reported;
    run_phase(cycles);
    if (share_reports[func][units] - first != expected ||
        share_reported - first_total != expected) begin
      fail($sformatf("%s: %0d reports of function %0d with %0d units and %0d in all, expected %0d",
                     what, share_reports[func][units] - first, func, units,
                     share_reported - first_total, expected));
    end
  endtask

  task automatic wait_drained(int limit);
    int waited;
    waited = 0;
    while (func_busy != '0 || dma_wr_hdr_valid || cpl_hdr_valid || dma_rd_valid ||
           misc_valid != '0 || stream_busy()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        fail("queues did not drain");
        break;
      end
    end
  endtask

  initial begin
    int target;
    dma_wr_line_valid = 0;
    dma_wr_hdr_valid = 0;
    dma_rd_valid = 0;
    cpl_line_valid = 0;
    cpl_hdr_valid = 0;
    misc_valid = '0;
    dma_wr_line = '0;
    dma_wr_hdr = '0;
    dma_rd = '0;
    cpl_line = '0;
    cpl_hdr = '0;
    for (int port = 0; port < NumMisc; port++) begin
      misc_desc[port] = '0;
      misc_line[port] = '0;
    end
    p_ready = 0;
    np_ready = 0;
    func_in_reset = '0;
    link_down = 0;
    tx_ok = '0;
    debit_pool = '0;
    debit_pipe[0] = '0;
    debit_pipe[1] = '0;
    tx_ok_prev = '0;
    tx_ok_before = '0;
    wr_src = '{default: 0};
    tags_released = '{default: 0};
    np_port_held = '{default: 0};
    np_done_seen = '{default: 0};
    atc_port_held = '{default: 0};
    share_held = '{default: '{default: 0}};
    share_reports = '{default: '{default: 0}};
    cpl_src = '{default: 0};
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    cpl_stream = $test$plusargs("cpl_stream");

    if ($test$plusargs("line_rate")) begin
      // One-line DMA writes offered on every cycle, full credits and a ready packer
      line_rate = 1'b1;
      short_dma_only = 1'b1;
      p_ok_pct = 100;
      np_ok_pct = 100;
      ready_pct = 100;
      run_phase(200);
      rate_window = 1'b1;
      run_phase(RateCycles);
      rate_window = 1'b0;
      $display("tx_queues: %0d of %0d cycles took a write header and %0d a line", rate_taken,
               rate_cycles, rate_lines);
      if (rate_cycles < RateCycles - 1) fail($sformatf("only %0d cycles measured", rate_cycles));
      if (rate_taken != rate_cycles || rate_lines != rate_cycles) begin
        fail($sformatf(
             "the DMA write port took %0d headers and %0d lines in %0d cycles",
             rate_taken,
             rate_lines,
             rate_cycles
             ));
      end
      if (outputs < rate_taken) fail($sformatf("only %0d TLPs went out", outputs));
    end else if ($test$plusargs("store_full")) begin
      int id, waited, taken, last_taken, held_headers, held_lines;
      tlp_hdr_t hdr;
      // Function 0 offers strict writes on VC 0 while posted credits stay closed, until the
      // DMA write port stops taking them. Function 1 then offers a completion and enters
      // reset. With +cpl_data the writes are four lines long, the completion carries four
      // lines, and the misc ports add messages of VC 0 and a configuration completion.
      store_full = 1'b1;
      one_queue = 1'b1;
      short_dma_only = 1'b1;
      full_line_writes = $test$plusargs("cpl_data");
      p_ok_pct = 0;
      np_ok_pct = 100;
      ready_pct = 100;
      load_pct = 100;
      waited = 0;
      taken = 0;
      last_taken = -1;
      while (taken != last_taken && waited < 20000) begin
        last_taken = taken;
        run_phase(200);
        waited += 200;
        taken = filled_writes;
      end
      generating = 0;
      run_phase(20);
      held_headers = fdl_txq_pkg::PC_ENTRIES - int'(dut.pc_free_count);
      held_lines = fdl_txq_pkg::PAY_LINES - int'(dut.pay_free_count);
      $display("tx_queues: %0d writes queued, %0d headers and %0d lines held, credits closed",
               filled_writes, held_headers, held_lines);
      if (taken != last_taken) fail("the DMA write port kept taking writes behind closed credits");
      if (held_lines < PostedCapLines - 4) begin
        fail($sformatf("the writes held only %0d lines", held_lines));
      end
      if (held_lines > PostedCapLines + 8) begin
        fail($sformatf("the writes of one VC held %0d lines", held_lines));
      end

      // Messages of VC 0 on misc port 1 until the port stops taking them
      if ($test$plusargs("cpl_data")) begin
        int messages;
        messages = 0;
        waited = 0;
        while (waited < 50) begin
          @(negedge clk);
          if (!misc_valid[1]) begin
            id = next_id++;
            hdr = '0;
            hdr.tlp_type = TLP_MSG;
            hdr.req_id = 16'd3;
            hdr = with_id(hdr, id);
            record(id, hdr, 3, SrcMisc + 1);
            misc_id[1] = id;
            misc_desc[1] = '{xlat: '0, func: FUNC_W'(3), hdr: hdr};
            misc_line[1] = line_data(id, 0);
            misc_valid[1] = 1'b1;
            messages++;
            waited = 0;
          end else begin
            waited++;
          end
        end
        $display("tx_queues: misc port 1 took %0d messages of VC 0", messages - 1);
        if (messages - 1 != MiscPostedCap) begin
          fail($sformatf("misc port 1 took %0d messages of VC 0 behind closed credits",
                         messages - 1));
        end

        // A configuration completion on another misc port goes past the waiting message
        @(negedge clk);
        id = next_id++;
        hdr = '0;
        hdr.tlp_type = TLP_CPL;
        hdr.req_id = 16'd2;
        hdr = with_id(hdr, id);
        record(id, hdr, 2, SrcMisc + 0);
        misc_id[0] = id;
        misc_desc[0] = '{xlat: '0, func: FUNC_W'(2), hdr: hdr};
        misc_line[0] = line_data(id, 0);
        misc_valid[0] = 1'b1;
        waited = 0;
        while (misc_valid[0] && waited < 20) begin
          @(negedge clk);
          waited++;
        end
        if (misc_valid[0]) fail("the configuration completion was not taken");
        if (!recs[id].enqueued) fail("the configuration completion was not queued");
      end

      @(negedge clk);
      id = next_id++;
      hdr = '0;
      hdr.tlp_type = TLP_CPL;
      if ($test$plusargs("cpl_data")) begin
        hdr.tlp_type = TLP_CPLD;
        hdr.len_dw   = LEN_W'(128);
      end
      hdr.req_id = 16'd1;
      hdr = with_id(hdr, id);
      record(id, hdr, 1, SrcCpl);
      cpl_src.busy = 1'b1;
      cpl_src.id = id;
      cpl_src.lines_sent = 0;
      cpl_hdr = '{xlat: '0, func: FUNC_W'(1), hdr: hdr};
      func_in_reset[1] = 1'b1;

      // The completion is never held by credits, so the function must go quiet well
      // inside the 512 cycles that its reset may take beyond its completion timeout
      waited = 0;
      while (!func_busy[1] && waited < 20) begin
        @(posedge clk);
        waited++;
      end
      if (!func_busy[1]) fail("the completion of function 1 was not taken");
      waited = 0;
      while (func_busy[1] && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      $display("tx_queues: function 1 busy for %0d cycles of its reset", waited);
      if (waited >= 512) begin
        fail($sformatf("function 1 stayed busy in reset for %0d cycles behind a full store",
                       waited));
      end

      @(negedge clk);
      func_in_reset[1] = 1'b0;
      p_ok_pct = 100;
    end else if ($test$plusargs("posted_stall")) begin
      // Posted credits of each VC are opened and closed by hand, and the model checks every
      // bit in every cycle. Functions 1 and 2 stall on VC 0, function 1 with relaxed writes
      // only and function 2 with strict ones. Functions 2 and 3 stall on VC 1. Function 3's
      // completion and read on VC 0 are picked while VC 0 stalls, which does not end the stall.
      stall_test = 1'b1;
      stall_queued_check = 1'b1;
      generating = 0;
      np_ok_pct = 100;
      ready_pct = 100;
      p_ok_forced = 1'b1;
      p_ok_force = 2'b11;
      run_phase(20);

      // VC 0 closes while VC 1 stays open. VC 0 has picked nothing yet, and its bits stay
      // clear until its first TLP has waited 256 cycles.
      @(negedge clk);
      p_ok_force = 2'b10;
      offer_misc(MISC_MSG, directed_hdr(TLP_MSG, 2, 0), 2);
      offer_write(1, 0, 1'b1);
      offer_write(1, 0, 1'b1);
      offer_write(0, 1, 1'b0);
      offer_write(1, 1, 1'b0);
      for (int n = 0; n < StallWrites; n++) offer_write(2, 0, 1'b0);
      run_phase(StallCycles + 40);
      for (int func = 0; func < 4; func++) begin
        expect_stall(0, func, func == 1 || func == 2, "VC 0 closed");
        expect_stall(1, func, 1'b0, "VC 0 closed");
      end
      if (!recs[misc_id[MISC_MSG]].enqueued) fail("the message of function 2 was not taken");

      // VC 1 closes as well, with writes of functions 2 and 3 behind it, while function 3's
      // completion and read leave on VC 0
      @(negedge clk);
      p_ok_force = 2'b00;
      offer_cpl(directed_cpl(3, 0, 0, 0, 4), 3);
      offer_read(3, 0);
      offer_write(2, 1, 1'b0);
      offer_write(3, 1, 1'b0);
      offer_write(3, 1, 1'b1);
      run_phase(StallCycles + 40);
      for (int func = 0; func < 4; func++) begin
        expect_stall(1, func, func == 2 || func == 3, "both VCs closed");
      end
      if (!recs[id_of(cpl_hdr.hdr)].started) fail("the completion of function 3 was not sent");
      if (!recs[id_of(dma_rd.hdr)].started) fail("the read of function 3 was not sent");

      // VC 0 opens for one cycle, enough for one posted pick
      @(negedge clk);
      p_ok_force = 2'b01;
      @(negedge clk);
      p_ok_force = 2'b00;
      run_phase(6);
      expect_stall(0, 1, 1'b0, "VC 0 open for a cycle");
      expect_stall(0, 2, 1'b0, "VC 0 open for a cycle");
      expect_stall(1, 2, 1'b1, "VC 0 open for a cycle");
      run_phase(StallCycles - 40);
      expect_stall(0, 2, 1'b0, "VC 0 closed again for fewer than 256 cycles");
      run_phase(60);
      expect_stall(0, 2, 1'b1, "VC 0 closed again");

      // VC 0 opens long enough for function 1's writes to leave, but not all of function 2's
      @(negedge clk);
      p_ok_force = 2'b01;
      run_phase(24);
      @(negedge clk);
      p_ok_force = 2'b00;
      run_phase(StallCycles + 40);
      expect_stall(0, 1, 1'b0, "function 1's writes left");
      expect_stall(0, 2, 1'b1, "function 1's writes left");

      // Function 2's reset purges its posted TLPs on both VCs while they stay closed. A purge
      // is not a posted pick, so function 3 stays stalled on VC 1.
      @(negedge clk);
      func_in_reset[2] = 1'b1;
      run_phase(100);
      expect_stall(0, 2, 1'b0, "function 2 in reset");
      expect_stall(1, 2, 1'b0, "function 2 in reset");
      expect_stall(1, 3, 1'b1, "function 2 in reset");
      run_phase(DropCycles);
      @(negedge clk);
      func_in_reset[2] = 1'b0;

      // A link down clears function 3's stall, and writes taken after it stall again once
      // they have waited 256 cycles
      pulse_link_down(3);
      expect_stall(1, 3, 1'b0, "link down");
      offer_write(3, 1, 1'b1);
      offer_write(3, 1, 1'b1);
      run_phase(StallCycles + 40);
      expect_stall(1, 3, 1'b1, "VC 1 closed after the link down");

      // A slow peer on VC 0 keeps the class ineligible on most cycles, but a write still
      // leaves every few dozen cycles, so functions 0 and 1 never stall there. Function 3 stays
      // stalled on VC 1 meanwhile.
      @(negedge clk);
      p_slow = 2'b01;
      for (int n = 0; n < SlowWrites; n++) begin
        offer_write(n % 2, 0, n % 4 == 3, SlowWriteLines * LINE_DW);
      end
      run_phase(SlowCycles);
      for (int func = 0; func < 4; func++) expect_stall(0, func, 1'b0, "slow peer on VC 0");
      expect_stall(1, 3, 1'b1, "slow peer on VC 0");
      if (stall_counted[0][0] == 0 || stall_counted[0][1] == 0) begin
        fail("the slow peer's writes ran out before the end of its phase");
      end
      @(negedge clk);
      p_slow = 2'b00;
      $display("tx_queues: slow peer for %0d cycles, class eligible on %0d, %0d posted picks",
               slow_cycles, slow_ok_cycles, slow_picks);
      $display("tx_queues: slow peer's longest run between picks %0d, longest closed run %0d",
               slow_longest_quiet, slow_longest_closed);
      if (slow_stall_cycles != 0) begin
        fail($sformatf("a posted stall of VC 0 was set on %0d cycles of the slow peer",
                       slow_stall_cycles));
      end
      if (slow_ok_cycles * 10 > slow_cycles || slow_longest_quiet >= StallCycles ||
          slow_picks < slow_cycles / (3 * SlowReturnCycles)) begin
        fail("the slow peer did not keep the class closed on most cycles while writes left");
      end

      @(negedge clk);
      p_ok_force = 2'b11;
      run_phase(300);
      $display("tx_queues: posted stall set for %0d, %0d, %0d and %0d cycles, first cycles %0d",
               stall_ones[0][1], stall_ones[0][2], stall_ones[1][2], stall_ones[1][3],
               stall_cases[CASE_FIRST]);
      $display("tx_queues: posted stall clear in %0d short runs, %0d fresh, %0d picked",
               stall_cases[CASE_SHORT], stall_cases[CASE_FRESH], stall_cases[CASE_PICKED]);
      $display("tx_queues: posted stall clear in %0d link down, %0d left, %0d beside, %0d slow",
               stall_cases[CASE_LINK_DOWN], stall_cases[CASE_LEFT], stall_cases[CASE_BESIDE],
               stall_cases[CASE_SLOW]);
      if (stall_ones[0][1] == 0 || stall_ones[0][2] == 0 || stall_ones[1][2] == 0 ||
          stall_ones[1][3] == 0) begin
        fail("a posted stall was never checked set");
      end
      for (int kind = CASE_FIRST; kind < CASE_COUNT; kind++) begin
        stall_case_e name;
        name = stall_case_e'(kind);
        if (stall_cases[kind] == 0) fail($sformatf("posted stall case %s never checked", name.name()));
      end
    end else if ($test$plusargs("cpl_shares")) begin
      // One TLP at a time with full credits: a completion of the completion port, the
      // configuration port or the UR port is reported with its units once its header is read,
      // and one of the message port is not. A read of the DMA read port is reported as well.
      automatic cpl_case_t cases[] = '{
          '{-1, 0, 8, 0, 32},
          '{-1, 1, 32, 64, 128},
          '{-1, 2, 33, 124, 260},
          '{-1, 3, 0, 0, 0},
          '{MISC_CFG, 1, 1, 8, 4},
          '{MISC_CFG, 2, 0, 100, 200},
          '{MISC_UR, 3, 0, 0, 4},
          '{MISC_UR, 0, 0, 0, 130},
          '{MISC_MSG, 0, 0, 0, 4},
          '{MISC_MSG, 1, 1, 64, 300}
      };
      automatic int dropped_share[int];
      automatic int dropped_msg = 0;
      automatic int held_port[4] = '{-1, MISC_CFG, MISC_UR, MISC_MSG};
      automatic int expected[4] = '{0, 0, 0, 0};
      int done_first, reports_first[4];
      tlp_hdr_t hdr;
      tlp_hdr_t held_hdr[4];
      directed_room = 1'b1;
      generating = 0;
      p_ok_pct = 100;
      np_ok_pct = 100;
      ready_pct = 100;
      run_phase(20);
      foreach (cases[n]) begin
        hdr = directed_cpl(cases[n].func, n % 2, cases[n].dws, cases[n].lower_addr,
                           cases[n].byte_count);
        @(negedge clk);
        if (cases[n].port < 0) offer_cpl(hdr, cases[n].func);
        else offer_misc(cases[n].port, hdr, cases[n].func);
        expect_share_reports(cases[n].func, units_of(hdr), (cases[n].port == MISC_MSG) ? 0 : 1,
                             60, $sformatf("completion %0d at its pop", n));
        if (!recs[id_of(hdr)].started) fail($sformatf("completion %0d was not sent", n));
      end
      done_first = np_done_seen[2];
      @(negedge clk);
      offer_read(2, 1);
      @(negedge clk);
      offer_misc(MISC_MSG, directed_hdr(TLP_CFGRD, 2, 1), 2);
      run_phase(60);
      if (np_done_seen[2] - done_first != 1) begin
        fail($sformatf("%0d read-back reports for one DMA read and one misc request",
                       np_done_seen[2] - done_first));
      end

      // Function 2's completions and read on VC 0 wait behind its message while posted
      // credits are closed, so nothing is reported until a link down drops them all
      p_ok_pct = 0;
      run_phase(5);
      @(negedge clk);
      offer_misc(MISC_MSG, directed_hdr(TLP_MSG, 2, 0), 2);
      wait_taken("message of function 2");
      held_hdr = '{
          directed_cpl(2, 0, 32, 64, 128),
          directed_cpl(2, 0, 1, 0, 4),
          directed_cpl(2, 0, 0, 120, 200),
          directed_cpl(2, 0, 0, 0, 4)
      };
      @(negedge clk);
      foreach (held_hdr[n]) begin
        if (held_port[n] < 0) offer_cpl(held_hdr[n], 2);
        else offer_misc(held_port[n], held_hdr[n], 2);
        if (held_port[n] != MISC_MSG) expected[units_of(held_hdr[n])]++;
      end
      offer_read(2, 0);
      wait_taken("completions and read of function 2");
      done_first = np_done_seen[2];
      reports_first = share_reports[2];
      run_phase(60);
      if (share_reported != share_taken - 3) begin
        fail("a completion behind a held message was reported");
      end
      if (np_done_seen[2] != done_first) fail("a read behind a held message was reported");
      pulse_link_down(3);
      run_phase(60);
      for (int units = 1; units < 4; units++) begin
        if (share_reports[2][units] - reports_first[units] != expected[units]) begin
          fail($sformatf("link down: function 2 reported %0d completions of %0d units, not %0d",
                         share_reports[2][units] - reports_first[units], units, expected[units]));
        end
      end
      foreach (held_hdr[n]) begin
        if (recs[id_of(held_hdr[n])].started) fail($sformatf("held completion %0d was sent", n));
      end
      if (np_done_seen[2] - done_first != 1) begin
        fail($sformatf("%0d read-back reports for the read dropped at link down",
                       np_done_seen[2] - done_first));
      end

      // Random traffic with link downs, then the count of share completions that a link down
      // dropped, by source
      generating = 1;
      p_ok_pct = 70;
      np_ok_pct = 70;
      ready_pct = 80;
      for (int n = 0; n < 6; n++) begin
        run_phase(600);
        p_ok_pct = 0;
        run_phase(200);
        pulse_link_down($urandom_range(1, 8));
        p_ok_pct = 70;
      end
      generating = 0;
      wait_drained(20000);
      run_phase(20);
      foreach (recs[id]) begin
        if (!recs[id].enqueued || recs[id].started || recs[id].queue != Q_CPL) continue;
        if (recs[id].share) dropped_share[recs[id].source]++;
        else dropped_msg++;
      end
      $display("tx_queues: completions dropped at link down, %0d %0d %0d with a share, %0d without",
               dropped_share[SrcCpl], dropped_share[SrcMisc+MISC_CFG],
               dropped_share[SrcMisc+MISC_UR], dropped_msg);
      if (!dropped_share.exists(SrcCpl) || !dropped_share.exists(SrcMisc + MISC_CFG) ||
          !dropped_share.exists(SrcMisc + MISC_UR) || dropped_msg == 0) begin
        fail("a source had no completion dropped at link down");
      end
    end else if ($test$plusargs("cpl_nodata_held")) begin
      // The completion commit register waits behind a DMA write of function 0 on VC 0 that
      // is held at the posted cap, and the completions of a pattern stream in behind it, one
      // without data between two with data. Opening the credits at offsets around the start
      // of the stream frees the commit register at every point of the sequence, and the
      // sweep is repeated until it has freed in each of the first CommitSpan cycles from the
      // pattern's first take. Each pattern gives the lines of its completions, and -1 ends
      // it.
      localparam int CommitSpan = 9;
      localparam int Sweeps = 4;
      automatic int patterns[4][4] = '{
          '{1, 0, 1, -1},
          '{2, 0, 1, -1},
          '{0, 0, 2, -1},
          '{1, 0, 0, 1}
      };
      int ids[$];
      int waited;
      bit commit_offsets[longint];
      cpl_held = 1'b1;
      stream_gap_pct = 0;
      cpl_stream = 1'b1;
      generating = 0;
      np_ok_pct = 100;
      ready_pct = 100;
      foreach (patterns[pattern]) begin
        for (int sweep = 0; sweep < Sweeps * 15 && errors == 0; sweep++) begin
          automatic int offset = sweep % 15 - 10;
          automatic bit all_seen = 1'b1;
          if (offset == -10) begin
            for (int commit = 0; commit < CommitSpan; commit++) begin
              all_seen &= commit_offsets.exists(longint'(commit));
            end
            if (all_seen && sweep != 0) break;
          end

          // Writes of function 0 on VC 0 behind closed credits until the port stops taking
          one_queue = 1'b1;
          writes_only = 1'b1;
          rd_paced = 1'b1;
          load_pct = 100;
          p_ok_pct = 0;
          generating = 1;
          waited = 0;
          while (waited < 30) begin
            @(posedge clk);
            waited = ((dma_wr_hdr_valid && dma_wr_hdr_ready) ||
                      (dma_wr_line_valid && dma_wr_line_ready)) ? 0 : waited + 1;
          end
          generating = 0;
          one_queue = 1'b0;
          writes_only = 1'b0;

          // A completion of function 0 on VC 0 waits in the commit register
          @(negedge clk);
          held_id = stream_cpl(0, 0, 1);
          waited = 0;
          while (!(dut.u_input.commit_valid_q[1] && recs[held_id].enqueued) && waited < 50) begin
            @(negedge clk);
            waited++;
          end
          if (!dut.u_input.commit_valid_q[1]) begin
            fail($sformatf("pattern %0d offset %0d: the completion commit register is empty",
                           pattern, offset));
          end

          // The pattern, with the credits opened before or after its start
          if (offset < 0) begin
            p_ok_pct = 100;
            repeat (-offset) @(negedge clk);
          end
          ids.delete();
          for (int n = 0; n < 4 && patterns[pattern][n] >= 0; n++) begin
            ids.push_back(stream_cpl(1 + n % 3, n % 2, patterns[pattern][n]));
          end
          repeat (offset) @(negedge clk);
          p_ok_pct = 100;
          wait_drained(2000);
          commit_offsets[held_commit_cycle - recs[ids[0]].enq_cycle] = 1'b1;
          foreach (ids[n]) begin
            if (!recs[ids[n]].finished) begin
              fail($sformatf("pattern %0d offset %0d: completion %0d of the pattern not sent",
                             pattern, offset, n));
            end
          end
        end
        $display("tx_queues: pattern %0d, %0d cycles with a header without data on offer behind a held header",
                 pattern, nodata_behind_held);
        begin
          string seen;
          seen = "";
          foreach (commit_offsets[offset]) seen = {seen, $sformatf(" %0d", offset)};
          $display("tx_queues: pattern %0d, the held completion committed at%s cycles from the pattern's first take",
                   pattern, seen);
        end
        for (int commit = 0; commit < CommitSpan; commit++) begin
          if (!commit_offsets.exists(longint'(commit))) begin
            fail($sformatf("pattern %0d: the held completion never committed %0d cycles after the first take",
                           pattern, commit));
          end
        end
        commit_offsets.delete();
        if (nodata_behind_held == 0) begin
          fail($sformatf("pattern %0d never offered a header without data behind a held header",
                         pattern));
        end
        nodata_behind_held = 0;
        if (errors != 0) break;
      end
    end else if ($test$plusargs("misc_cpl_room")) begin
      // Function 3's message holds its completions on VC 0 while posted credits are closed.
      // The message port takes 8 completions and is then masked, while the configuration and
      // UR ports still send theirs.
      int taken, pending;
      directed_room = 1'b1;
      generating = 0;
      p_ok_pct = 0;
      np_ok_pct = 100;
      ready_pct = 100;
      run_phase(20);
      @(negedge clk);
      offer_misc(MISC_MSG, directed_hdr(TLP_MSG, 3, 0), 3);
      wait_taken("message of function 3");
      fill_misc(MISC_MSG, TLP_CPL, 3, 0, taken);
      pending = misc_id[MISC_MSG];
      $display("tx_queues: the message port took %0d completions behind a held message", taken);
      if (taken != MiscCplCap) begin
        fail($sformatf("the message port took %0d completions, expected %0d", taken,
                       MiscCplCap));
      end
      @(negedge clk);
      offer_misc(MISC_CFG, directed_cpl(3, 0, 1, 4, 4), 3);
      offer_misc(MISC_UR, directed_cpl(3, 1, 0, 0, 4), 3);
      offer_misc(MISC_ATC, directed_hdr(TLP_MSG, 1, 1), 1);
      run_phase(40);
      for (int port = 0; port < NumMisc; port++) begin
        if (port != MISC_MSG && misc_valid[port]) begin
          fail($sformatf("misc port %0d was held with the message port", port));
        end
      end
      if (recs[pending].enqueued) fail("the message port's ninth completion was taken");
      p_ok_pct = 100;
      run_phase(100);
      if (!recs[pending].enqueued) fail("the message port's ninth completion stayed masked");
    end else if ($test$plusargs("misc_np_room")) begin
      // With non-posted credits closed, one misc port at a time offers requests until it is
      // masked at 32, and the other still sends its 32. Then both go on once the requests
      // leave. The two rounds swap which port fills first.
      int taken[2], pending[2];
      automatic int ports[2] = '{MISC_MSG, MISC_ATC};
      automatic tlp_type_e types[2] = '{TLP_CFGRD, TLP_TRANS_REQ};
      directed_room = 1'b1;
      generating = 0;
      p_ok_pct = 100;
      ready_pct = 100;
      for (int round = 0; round < 2; round++) begin
        np_ok_pct = 0;
        run_phase(20);
        for (int n = 0; n < 2; n++) begin
          int slot;
          slot = (round == 0) ? n : 1 - n;
          fill_misc(ports[slot], types[slot], slot + 1, slot, taken[slot]);
          pending[slot] = misc_id[ports[slot]];
          $display("tx_queues: misc port %0d took %0d requests%s", ports[slot], taken[slot],
                   (n == 1) ? " with the other port masked" : "");
          if (taken[slot] != MiscNpCap) begin
            fail($sformatf("misc port %0d took %0d requests, expected %0d", ports[slot],
                           taken[slot], MiscNpCap));
          end
        end
        @(negedge clk);
        offer_misc(MISC_CFG, directed_cpl(0, 0, 0, 0, 4), 0);
        run_phase(40);
        if (misc_valid[MISC_CFG]) fail("the configuration port was held by masked requests");
        if (recs[pending[0]].enqueued || recs[pending[1]].enqueued) begin
          fail("a request past the 32 of its port was taken");
        end
        np_ok_pct = 100;
        run_phase(300);
        if (!recs[pending[0]].enqueued || !recs[pending[1]].enqueued) begin
          fail("a masked request was not taken once the requests left");
        end
        wait_drained(5000);
      end
    end else if ($test$plusargs("link_blips")) begin
      // One-cycle link downs in mid traffic. Nothing of a TLP cut off by one may reach the
      // packer afterwards, so every TLP that comes out starts with its header.
      link_blips = 1'b1;
      run_phase(1000);
      for (int n = 0; n < 40; n++) begin
        run_phase($urandom_range(40, 160));
        pulse_link_down(1);
        blips++;
      end
      run_phase(500);
      $display("tx_queues: %0d one-cycle link downs, %0d link-down drops", blips, link_down_drops);
      if (link_down_drops == 0) fail("no TLP was dropped by a one-cycle link down");
    end else if ($test$plusargs("short_link_downs")) begin
      // A backlog under scarce credits, then link downs from one to 64 cycles long
      automatic int lengths[] = '{1, 2, 3, 4, 6, 8, 12, 16, 32, 64};
      short_link_downs = 1'b1;
      p_ok_pct = 50;
      np_ok_pct = 50;
      run_phase(500);
      foreach (lengths[n]) begin
        int sent;
        sent = outputs;
        run_phase(500);
        if (outputs == sent) fail($sformatf("nothing left before link down %0d", n));
        pulse_link_down(lengths[n]);
      end
      run_phase(500);
      $display("tx_queues: %0d link downs, %0d link-down drops", lengths.size(), link_down_drops);
      if (link_down_drops == 0) fail("no TLP was dropped by a link down");
    end else if ($test$plusargs("link_down_edges")) begin
      automatic int lengths[] = '{1, 2, 3, 4, 5, 8};
      link_down_edges = 1'b1;
      p_ok_pct = 90;
      np_ok_pct = 90;
      run_phase(500);
      for (int round = 0; round < 30; round++) begin
        foreach (lengths[n]) begin
          run_phase($urandom_range(100, 300));
          pulse_link_down(lengths[n]);
        end
      end
      run_phase(500);
    end else if ($test$plusargs("misc_writes")) begin
      // Every misc port offers memory writes, beside DMA writes and the other ports, with
      // posted credits coming and going. Each VC's misc posted room holds 8 TLPs, so the
      // ports must keep taking them as they leave.
      misc_writes = 1'b1;
      run_phase(4000);
      p_ok_pct = 100;
      run_phase(1000);
      $display("tx_queues: misc ports took %0d and %0d memory writes on VC 0 and 1",
               misc_writes_taken[0], misc_writes_taken[1]);
      for (int vc = 0; vc < 2; vc++) begin
        if (misc_writes_taken[vc] < 8 * MiscPostedCap) begin
          fail($sformatf("misc ports took only %0d memory writes on VC %0d", misc_writes_taken[vc],
                         vc));
        end
      end
    end else if ($test$plusargs("reads_behind_rivals")) begin
      // As below, and functions 1 to 3 offer reads on the same VC through the misc ports,
      // so the non-posted credit bit comes and goes with their debits
      reads_behind_writes = 1'b1;
      rival_reads = 1'b1;
      np_credit_model = 1'b1;
      writes_only = 1'b1;
      short_dma_only = 1'b1;
      one_queue = 1'b1;
      rd_paced = 1'b1;
      load_pct = 100;
      p_ok_pct = 100;
      ready_pct = 100;
      run_paced_reads();
      $display("tx_queues: %0d of %0d reads left beside rival reads, longest wait %0d cycles",
               paced_reads_out, paced_reads, longest_read_wait);
      check_paced_reads();
    end else if ($test$plusargs("reads_behind_writes")) begin
      // One function and VC streams one-line writes at one a cycle with full credits, so a
      // posted TLP is always in flight, and a read joins every 400 cycles
      reads_behind_writes = 1'b1;
      writes_only = 1'b1;
      short_dma_only = 1'b1;
      one_queue = 1'b1;
      rd_paced = 1'b1;
      load_pct = 100;
      p_ok_pct = 100;
      np_ok_pct = 100;
      ready_pct = 100;
      run_paced_reads();
      $display(
          "tx_queues: %0d of %0d reads left during the writes, longest wait %0d cycles and at most %0d later writes after the earlier ones",
          paced_reads_out, paced_reads, longest_read_wait, most_passing);
      check_paced_reads();
    end else begin
      // Saturating traffic, random credits and backpressure
      run_phase(3000);

      // No posted or non-posted credits: completions must keep flowing
      p_ok_pct  = 0;
      np_ok_pct = 0;
      run_phase(800);
      p_ok_pct  = 70;
      np_ok_pct = 70;
      run_phase(1000);

      // Function reset of one function under traffic, credits scarce
      p_ok_pct = 20;
      reset_focus = 1;
      run_phase(100);
      func_in_reset[1] <= 1'b1;
      run_phase(600);
      reset_focus = -1;
      for (int qclass = 0; qclass < 3; qclass++) begin
        if (dut.u_sched.nonempty_q[qclass][2] || dut.u_sched.nonempty_q[qclass][3]) begin
          fail($sformatf("queue %0d of the function in reset not purged", qclass));
        end
      end
      func_in_reset[1] <= 1'b0;
      p_ok_pct = 70;
      run_phase(1500);

      // Link down in mid traffic
      link_down <= 1'b1;
      run_phase(300);
      link_down <= 1'b0;
      run_phase(2000);

      // Everything into one function and VC, so its queues are picked back to back
      one_queue = 1'b1;
      ready_pct = 95;
      run_phase(2000);
      one_queue  = 1'b0;
      ready_pct  = 80;

      // One function and VC backlogged behind closed credits, then drained with full
      // credits: the posted queue and then the non-posted queue are picked on every cycle
      generating = 0;
      wait_drained(20000);
      one_queue = 1'b1;
      short_dma_only = 1'b1;
      p_ok_pct = 0;
      np_ok_pct = 0;
      load_pct = 100;
      generating = 1;
      run_phase(120);
      generating = 0;
      run_phase(20);
      pc_again_picks = 0;
      np_again_picks = 0;
      p_ok_pct = 100;
      np_ok_pct = 100;
      ready_pct = 100;
      run_phase(400);
      $display("tx_queues: one queue, %0d writes and %0d reads queued, %0d and %0d picked again",
               filled_writes, filled_reads, pc_again_picks, np_again_picks);
      if (filled_writes < 20 || filled_reads < 20) fail("one-queue phase queued too little");
      if (pc_again_picks < filled_writes - 4) begin
        fail(
            $sformatf(
            "posted queue picked again only %0d times for %0d writes", pc_again_picks, filled_writes
            ));
      end
      if (np_again_picks < filled_reads - 4) begin
        fail($sformatf(
             "non-posted queue picked again only %0d times for %0d reads",
             np_again_picks,
             filled_reads
             ));
      end
      one_queue = 1'b0;
      short_dma_only = 1'b0;
      generating = 1;

      // Light load, full credits
      load_pct = 15;
      p_ok_pct = 100;
      np_ok_pct = 100;
      ready_pct = 100;
      run_phase(1500);
    end

    // Drain
    generating = 0;
    wait_drained(20000);
    run_phase(20);

    // Nothing is queued, so no room may still be counted, and every completion of a share
    // was reported
    for (int func = 0; func < NumFunc; func++) begin
      if (np_port_held[func] != 0) begin
        fail($sformatf("function %0d: %0d read requests never reported done", func,
                       np_port_held[func]));
      end
      if (atc_port_held[func] != 0) begin
        fail($sformatf("function %0d: %0d translation requests never reported done", func,
                       atc_port_held[func]));
      end
      for (int units = 1; units < 4; units++) begin
        if (share_held[func][units] != 0) begin
          fail($sformatf("function %0d: %0d completions of %0d units never reported", func,
                         share_held[func][units], units));
        end
      end
    end
    if (share_reported != share_taken) begin
      fail($sformatf("%0d completions of a share taken, %0d reported", share_taken,
                     share_reported));
    end
    if (dut.u_input.misc_cpl_q != '0) begin
      fail($sformatf("%0d misc completions still counted", dut.u_input.misc_cpl_q));
    end
    for (int count = 0; count < 2; count++) begin
      if (dut.u_input.misc_np_q[count] != '0) begin
        fail($sformatf("%0d misc non-posted TLPs of count %0d still counted",
                       dut.u_input.misc_np_q[count], count));
      end
    end
    for (int vc = 0; vc < 2; vc++) begin
      if (dma_wr_queued[vc] != '0) begin
        fail($sformatf("VC %0d still counts %0d DMA write lines with the queues empty", vc,
                       dma_wr_queued[vc]));
      end
      if (dut.u_input.misc_posted_q[vc] != '0) begin
        fail($sformatf("VC %0d still counts %0d misc posted TLPs with the queues empty", vc,
                       dut.u_input.misc_posted_q[vc]));
      end
    end

    // Every TLP accounted for exactly once
    foreach (recs[id]) begin
      if (!recs[id].enqueued) continue;
      if (!recs[id].started && !may_drop(id)) begin
        fail($sformatf(
             "TLP id %0d (queue %0d, function %0d) lost", id, recs[id].queue, recs[id].func));
      end
      if (recs[id].queue == Q_NP && !recs[id].started && !recs[id].purge_reported) begin
        fail($sformatf("non-posted id %0d dropped without a purge report", id));
      end
    end
    // A drop counted by link down belongs to a posted TLP or completion taken before one
    begin
      int stale_unfinished;
      stale_unfinished = 0;
      foreach (recs[id]) begin
        if (recs[id].enqueued && recs[id].queue != Q_NP && !recs[id].finished &&
            recs[id].enq_cycle <= last_down_cycle) begin
          stale_unfinished++;
        end
      end
      if (link_down_drops > stale_unfinished) begin
        fail($sformatf("%0d drops counted by link down, only %0d TLPs were left to drop",
                       link_down_drops, stale_unfinished));
      end
    end

    // TLPs taken after each length of link down left, and those taken in its last cycle did not
    if (link_down_edges) begin
      bit last_of_down[longint];
      foreach (down_cycles[n]) last_of_down[down_cycles[n]] = 1'b1;
      foreach (down_cycles[n]) begin
        if (last_of_down.exists(down_cycles[n] + 1)) last_of_down.delete(down_cycles[n]);
      end
      foreach (recs[id]) begin
        int bucket;
        if (!recs[id].enqueued) continue;
        // Lines taken before a link down and the header after it
        if (recs[id].started && recs[id].after_down >= 0 && recs[id].first_line_cycle >= 0 &&
            recs[id].first_line_cycle <=
            recs[id].enq_cycle - longint'(recs[id].after_down) - 1 -
            longint'(recs[id].down_length)) begin
          begun_across++;
        end
        if (recs[id].started && recs[id].after_down >= 0 && recs[id].after_down < EdgeOffsets) begin
          bucket = (recs[id].down_length > 4 ? 4 : recs[id].down_length) - 1;
          sent_after_down[bucket][recs[id].after_down]++;
        end
        if (!recs[id].started && last_of_down.exists(recs[id].enq_cycle)) begin
          foreach (down_cycles[n]) begin
            if (down_cycles[n] == recs[id].enq_cycle) begin
              int length;
              length = 1;
              while (n >= length &&
                     down_cycles[n-length] == recs[id].enq_cycle - longint'(length)) begin
                length++;
              end
              dropped_at_end[(length > 4 ? 4 : length) - 1]++;
            end
          end
        end
      end
      $display("tx_queues: %0d TLPs with lines taken before a link down and the header after it sent",
               begun_across);
      if (begun_across == 0) fail("no TLP begun before a link down was taken after it");
      for (int bucket = 0; bucket < 4; bucket++) begin
        $display("tx_queues: link downs of %0d%s cycles, %0d dropped from the last cycle, sent from the next cycles %0d %0d %0d %0d",
                 bucket + 1, bucket == 3 ? " or more" : "", dropped_at_end[bucket],
                 sent_after_down[bucket][0], sent_after_down[bucket][1],
                 sent_after_down[bucket][2], sent_after_down[bucket][3]);
        if (dropped_at_end[bucket] == 0) begin
          fail($sformatf("no TLP taken in the last cycle of a link down of length class %0d",
                         bucket + 1));
        end
        for (int offset = 0; offset < EdgeOffsets; offset++) begin
          if (sent_after_down[bucket][offset] == 0) begin
            fail($sformatf("no TLP taken %0d cycles after a link down of length class %0d was sent",
                           offset, bucket + 1));
          end
        end
      end
    end

    // Every tag either reached the packer or came back exactly once
    for (int epoch = 0; epoch < 4; epoch++) begin
      target = unfinished_tags(epoch, 1'b0);
      if (tags_released[epoch] != target) begin
        fail($sformatf(
             "epoch %0d: %0d tags released, %0d TLPs with that tag dropped",
             epoch,
             tags_released[epoch],
             target
             ));
      end
    end
    if (tags_delivered + tags_released.sum() != tags_given) begin
      fail($sformatf(
           "%0d tags given, %0d delivered and %0d released",
           tags_given,
           tags_delivered,
           tags_released.sum()
           ));
    end
    if (!line_rate && !store_full && !link_blips && !short_link_downs && !reads_behind_writes &&
        !link_down_edges && !misc_writes && !directed_room && !stall_test && !cpl_held) begin
      if (releases_in_reset == 0) fail("no tag was released by a function reset");
      if (releases_in_link_down == 0) fail("no tag was released at link down");
      if (cpl_while_blocked == 0) fail("no completion passed while credits were blocked");
      if (outputs < 1000) fail($sformatf("only %0d TLPs went out", outputs));
      if (purges == 0) fail("no non-posted purge was seen");
      if (two_lane_cycles == 0) fail("the two lanes never moved in one cycle");
      if (link_down_drops == 0) fail("no TLP drop was counted at link down");
    end

    $display("tx_queues: %0d TLPs out, %0d purged non-posted, %0d order checks, %0d errors",
             outputs, purges, checks, errors);
    $display("tx_queues: %0d completions of a share reported", share_reported);
    $display(
        "tx_queues: %0d tags given, %0d delivered, %0d released (%0d in resets, %0d at link down)",
        tags_given, tags_delivered, tags_released.sum(), releases_in_reset, releases_in_link_down);
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tx_queues_order";
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $fatal(1, "TEST FAILED: %s", test_name);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(MaxCycles)) $fatal(1, "TEST FAILED: watchdog expired");
  end

endmodule
