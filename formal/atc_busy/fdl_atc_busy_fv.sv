// Translation cache busy bound for a function in reset: the reset walk and the invalidation queue

module fdl_atc_busy_fv
  import fdl_pkg::*;
  import fdl_atc_pkg::*;
#(
    parameter bit CheckLookups = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // DMA bridge
    input logic [1:0] lookup_valid_i,
    input atc_req_t   lookup_0_i,
    input atc_req_t   lookup_1_i,

    // Packer and transmit queues
    input xlat_tag_t release_i[NUM_XLAT_RELEASE],
    input logic      misc_ready_i,

    // Host
    input logic     cpl_valid_i,
    input rx_beat_t cpl_i,
    input logic     inv_valid_i,
    input tlp_hdr_t inv_i,

    input logic [3:0] ats_enable_i,
    input logic [3:0] in_reset_i,
    input logic       link_down_i
);

  localparam int unsigned Functions = 4;
  localparam int unsigned Sets = 2;
  localparam int unsigned Ways = 2;
  localparam int unsigned Slots = 2;
  localparam int unsigned SlotsPerFunction = 1;
  localparam int unsigned Ids = 2;
  localparam int unsigned InvDepth = 4;

  // The walker sees a reset two cycles after it begins, may have to finish a pass first,
  // then walks every set once, and drops the function's bit a cycle after the last read
  localparam int unsigned SeenBy = 3;
  localparam int unsigned PassCycles = Sets + 1;
  localparam int unsigned WalkBound = SeenBy + 2 * PassCycles + 1;
  localparam int unsigned AgeW = 8;

  typedef logic [AgeW-1:0] age_t;

  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Cache under proof
  logic lookup_valid[2];
  atc_req_t lookup[2];
  logic lookup_ready[2];
  logic result_valid[2];
  atc_rsp_t result[2];
  logic misc_valid;
  txq_desc_t misc_desc;
  logic [LINE_W-1:0] misc_line;
  logic inv_ready;
  err_event_t err[ATC_ERR_SOURCES];
  func_vec_t busy;
  cto_code_t [Functions-1:0] cto_code;
  logic inv_valid;

  assign lookup_valid[0] = lookup_valid_i[0];
  assign lookup_valid[1] = lookup_valid_i[1];
  assign lookup[0] = lookup_0_i;
  assign lookup[1] = lookup_1_i;
  assign cto_code = '0;

  // No invalidation reaches the cache during link down or in the cycle after
  logic link_down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_down_q <= 1'b0;
    end else begin
      link_down_q <= link_down_i;
    end
  end

  assign inv_valid = inv_valid_i && !link_down_i && !link_down_q;

  fdl_atc #(
      .NUM_FUNCTIONS     (Functions),
      .SETS              (Sets),
      .WAYS              (Ways),
      .SLOTS             (Slots),
      .SLOTS_PER_FUNCTION(SlotsPerFunction),
      .IDS               (Ids),
      .INV_DEPTH         (InvDepth)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (lookup_valid),
      .lookup_i       (lookup),
      .lookup_ready_o (lookup_ready),
      .result_valid_o (result_valid),
      .result_o       (result),
      .release_i      (release_i),
      .misc_valid_o   (misc_valid),
      .misc_desc_o    (misc_desc),
      .misc_line_o    (misc_line),
      .misc_ready_i   (misc_ready_i),
      .req_done_i     (1'b0),
      .req_done_func_i('0),
      .ats_cpl_valid_i(cpl_valid_i),
      .ats_cpl_i      (cpl_i),
      .inv_valid_i    (inv_valid),
      .inv_i          (inv_i),
      .inv_ready_o    (inv_ready),
      .ats_enable_i   (func_vec_t'(ats_enable_i)),
      .func_in_reset_i(func_vec_t'(in_reset_i)),
      .cto_code_i     (cto_code),
      .link_down_i    (link_down_i),
      .err_o          (err),
      .func_busy_o    (busy)
  );

  // Age of each reset: one in its first cycle
  age_t age_q[Functions];
  age_t age[Functions];

  always_comb begin
    for (int func = 0; func < Functions; func++) begin
      age[func] = in_reset_i[func] ? age_q[func] + 1'b1 : '0;
      if (in_reset_i[func] && age_q[func] == '1) begin
        age[func] = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '{default: '0};
    end else begin
      age_q <= age;
    end
  end

  // Busy bits of the walker and the invalidation queue
  func_vec_t walk_busy;

  assign walk_busy = u_dut.reset_busy | u_dut.inv_busy;

  // Invariants for the induction step
  always_comb begin
    if (!init_q) begin
      for (int func = 0; func < Functions; func++) begin
        if (in_reset_i[func]) begin
          assert (u_dut.in_reset_q[func] == (age[func] > age_t'(1)));
          if (age[func] > age_t'(1)) begin
            assert (u_dut.u_tags.in_reset_q[func] == (age[func] > age_t'(2)));
          end
          if (u_dut.u_tags.reset_pending_q[func]) begin
            assert (age[func] <= age_t'(SeenBy + PassCycles));
          end
          if (u_dut.u_tags.pass_reset_q[func] && u_dut.u_tags.pass_active_q) begin
            assert (age[func] <= age_t'(SeenBy + PassCycles + 1) +
                                 age_t'(u_dut.u_tags.walk_set_q));
          end
          if (u_dut.u_tags.pass_reset_q[func] && !u_dut.u_tags.pass_active_q) begin
            assert (age[func] <= age_t'(WalkBound));
          end
        end
      end
    end
  end

  // Property
  always_comb begin
    if (!init_q && !CheckLookups) begin
      for (int func = 0; func < Functions; func++) begin
        if (age[func] > age_t'(WalkBound)) begin
          assert (!walk_busy[func]);
        end
      end
    end
  end

  // Lookups: the bridge offers an id again only after its result, and a lookup of a
  // function holds it busy until its result
  localparam int unsigned LookupBound = 64;

  logic [1:0] open_q[2];
  logic [1:0] open_func_q[2][Ids];
  age_t lookup_age_q[Functions];
  logic [Functions-1:0] accepted;
  logic [2:0] open_count[Functions];

  always_comb begin
    accepted = '0;
    for (int port = 0; port < 2; port++) begin
      if (lookup_valid[port]) begin
        assume (lookup[port].id[ATC_ID_W-1:1] == '0);
        assume (!open_q[port][lookup[port].id[0]]);
        assume (lookup[port].func[FUNC_W-1:2] == '0);
      end
      if (lookup_valid[port] && lookup_ready[port]) begin
        accepted[lookup[port].func[1:0]] = 1'b1;
      end
    end
    for (int func = 0; func < Functions; func++) begin
      open_count[func] = '0;
      for (int port = 0; port < 2; port++) begin
        for (int id = 0; id < Ids; id++) begin
          open_count[func] += 3'(open_q[port][id] && int'(open_func_q[port][id]) == func);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '{default: '0};
      lookup_age_q <= '{default: '0};
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (u_dut.result && u_dut.s4_q.port == 1'(port)) begin
          open_q[port][u_dut.s4_q.id[0]] <= 1'b0;
        end
        if (lookup_valid[port] && lookup_ready[port]) begin
          open_q[port][lookup[port].id[0]] <= 1'b1;
          open_func_q[port][lookup[port].id[0]] <= lookup[port].func[1:0];
        end
      end
      for (int func = 0; func < Functions; func++) begin
        if (!in_reset_i[func] || accepted[func]) begin
          lookup_age_q[func] <= '0;
        end else if (lookup_age_q[func] != '1) begin
          lookup_age_q[func] <= lookup_age_q[func] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (!init_q && CheckLookups) begin
      for (int func = 0; func < Functions; func++) begin
        assert (int'(u_dut.u_busy.count_q[func]) == int'(open_count[func]));
        if (in_reset_i[func] && lookup_age_q[func] >= age_t'(LookupBound) &&
            age[func] > age_t'(WalkBound)) begin
          assert (!busy[func]);
        end
      end
    end
  end

  // Reachability: a reset held by a pass that was already walking, and one whose
  // invalidation was still queued when it began
  logic [Functions-1:0] walk_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_busy_q <= '0;
    end else begin
      walk_busy_q <= walk_busy[Functions-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q) begin
      cover (walk_busy_q[0] && !walk_busy[0] && age[0] == age_t'(WalkBound));
      cover (in_reset_i[1] && u_dut.inv_busy[1] && age[1] == age_t'(2));
    end
  end

  logic unused;
  assign unused = ^{result_valid[0], result_valid[1], result[0], result[1], misc_valid, misc_desc,
                    misc_line, inv_ready, err[0], err[1], err[2], busy};

endmodule
