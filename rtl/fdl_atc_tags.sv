// Tag store of the translation cache and its walker
//
// The 512 tags sit in flops so that a lookup can read a whole set while the walker reads
// and clears another. The walker visits one set a cycle, reading the set in one cycle and
// clearing in the next, and each pass serves the head invalidation, the functions whose
// reset began before the pass, or both. A fill chooses its way in the cycle it reads the set,
// writes it in the next, and wins over a clear of the same way because its translation is
// newer than the walk.

`include "fdl_assert.svh"

module fdl_atc_tags
  import fdl_pkg::*;
  import fdl_atc_pkg::*;
#(
    parameter  int unsigned SETS = ATC_SETS,
    parameter  int unsigned WAYS = ATC_WAYS,
    localparam int unsigned SetW = $clog2(SETS),
    localparam int unsigned WayW = $clog2(WAYS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup read and fill, pipeline stage 1
    input  logic                read_valid_i,
    input  logic     [SetW-1:0] read_set_i,
    output atc_tag_t            read_tags_o [WAYS],
    input  logic                fill_i,
    input  atc_tag_t            fill_tag_i,
    output logic     [WayW-1:0] fill_way_o,

    // Invalidation at the head of the queue
    input  logic     inv_valid_i,
    input  atc_inv_t inv_i,
    input  logic     epoch_room_i,
    output logic     inv_take_o,
    output logic     inv_done_o,

    input  func_vec_t func_in_reset_i,
    input  logic      link_down_i,
    output func_vec_t reset_busy_o
);

  // Store
  logic [WAYS-1:0] valid_q[SETS];
  atc_tag_t tags_q[SETS][WAYS];
  atc_tag_t stored[SETS][WAYS];
  logic [WayW-1:0] victim_q[SETS];
  logic [WAYS-1:0] clear[SETS];

  // Walker
  logic pass_active_q;
  logic pass_has_inv_q;
  logic [FUNC_W-1:0] pass_func_q;
  logic [PAGE_W-1:0] pass_page_q;
  logic [PAGE_W-1:0] pass_mask_q;
  func_vec_t pass_reset_q;
  logic [SetW-1:0] walk_set_q;
  logic read_valid_q;
  logic read_last_q;
  logic [SetW-1:0] read_set_q;
  atc_tag_t read_tags_q[WAYS];
  func_vec_t reset_pending_q;
  func_vec_t in_reset_q;
  logic pass_start;

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        stored[set][way] = tags_q[set][way];
        stored[set][way].valid = valid_q[set][way];
      end
    end
  end

  logic unused_inv;
  assign unused_inv = ^{inv_i.discard, inv_i.tag};

  // The fill taken in the cycle before is written one cycle late to keep the victim choice
  // off the write enables. A lookup read of its set sees it through this bypass.
  logic write_q;
  logic write_pointer_q;
  logic [SetW-1:0] write_set_q;
  logic [WayW-1:0] write_way_q;
  atc_tag_t write_tag_q;
  logic bypass;
  logic [WAYS-1:0] read_valid;
  logic [WayW-1:0] pointer;
  logic use_pointer;

  // Link down cancels the write in flight, so a lookup must not see it either. Otherwise a
  // link down shorter than the pipeline lets that lookup hit a way that was never filled.
  assign bypass = write_q && !link_down_i && (write_set_q == read_set_i);

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      read_tags_o[way] = stored[read_set_i][way];
      if (bypass && write_way_q == WayW'(way)) read_tags_o[way] = write_tag_q;
      read_valid[way] = read_tags_o[way].valid;
    end
  end

  // Victim: the first empty way, else the set's round-robin pointer
  always_comb begin
    pointer = victim_q[read_set_i] + WayW'(bypass && write_pointer_q);
    use_pointer = (read_valid == '1);
    fill_way_o = pointer;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (!read_valid[way]) fill_way_o = WayW'(way);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_pointer_q <= 1'b0;
    end else begin
      write_q <= fill_i && !link_down_i;
      write_pointer_q <= use_pointer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_i) begin
      write_set_q <= read_set_i;
      write_way_q <= fill_way_o;
      write_tag_q <= fill_tag_i;
    end
  end

  // Pass start
  assign inv_take_o = !pass_active_q && !read_valid_q && inv_valid_i && epoch_room_i;
  assign pass_start = !pass_active_q && !read_valid_q && (inv_take_o || reset_pending_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q <= 1'b0;
      pass_has_inv_q <= 1'b0;
      pass_reset_q <= '0;
      walk_set_q <= '0;
      read_valid_q <= 1'b0;
      read_last_q <= 1'b0;
      reset_pending_q <= '0;
      in_reset_q <= '0;
    end else begin
      in_reset_q <= func_in_reset_i;
      reset_pending_q <= (reset_pending_q & ~(pass_start ? reset_pending_q : '0)) |
          (func_in_reset_i & ~in_reset_q);
      read_valid_q <= pass_active_q;
      read_last_q <= pass_active_q && (walk_set_q == SetW'(SETS - 1));
      if (pass_start) begin
        pass_active_q <= 1'b1;
        pass_has_inv_q <= inv_take_o;
        pass_reset_q <= reset_pending_q;
        walk_set_q <= '0;
      end else if (pass_active_q) begin
        walk_set_q <= walk_set_q + 1'b1;
        if (walk_set_q == SetW'(SETS - 1)) pass_active_q <= 1'b0;
      end else if (!read_valid_q) begin
        pass_has_inv_q <= 1'b0;
        pass_reset_q   <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (inv_take_o) begin
      pass_func_q <= inv_i.func;
      pass_page_q <= inv_i.page;
      pass_mask_q <= atc_range_mask(inv_i.size_log2);
    end
    if (pass_active_q) begin
      read_set_q <= walk_set_q;
      for (int way = 0; way < WAYS; way++) begin
        read_tags_q[way] <= stored[walk_set_q][way];
      end
    end
  end

  // Clear the ways of the set read in the previous cycle
  logic [WAYS-1:0] walk_clear;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      atc_tag_t tag;
      logic in_range;
      tag = read_tags_q[way];
      in_range = pass_has_inv_q && (tag.func == pass_func_q) &&
          (((tag.page ^ pass_page_q) & pass_mask_q & atc_keep_mask(tag.size)) == '0);
      walk_clear[way] = read_valid_q && tag.valid && (in_range || pass_reset_q[tag.func]);
    end
  end

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      clear[set] = (read_set_q == SetW'(set)) ? walk_clear : '0;
    end
  end

  assign inv_done_o = read_last_q && pass_has_inv_q;

  // Store update. A fill wins over a clear of the same way, and link down empties it all.
  logic [WAYS-1:0] fill_enable[SETS];

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        fill_enable[set][way] = write_q && (write_set_q == SetW'(set)) &&
            (write_way_q == WayW'(way));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < SETS; set++) begin
        victim_q[set] <= '0;
        valid_q[set]  <= '0;
      end
    end else begin
      for (int set = 0; set < SETS; set++) begin
        if (write_q && write_pointer_q && (write_set_q == SetW'(set))) begin
          victim_q[set] <= victim_q[set] + 1'b1;
        end
        for (int way = 0; way < WAYS; way++) begin
          if (link_down_i) begin
            valid_q[set][way] <= 1'b0;
          end else if (fill_enable[set][way]) begin
            valid_q[set][way] <= 1'b1;
          end else if (clear[set][way]) begin
            valid_q[set][way] <= 1'b0;
          end
        end
      end
    end
  end

  // Tag fields need no reset, because nothing reads them while the way is invalid
  always_ff @(posedge clk_i) begin
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (fill_enable[set][way]) begin
          tags_q[set][way] <= write_tag_q;
        end
      end
    end
  end

  assign reset_busy_o = reset_pending_q | pass_reset_q;

  // Checks
  `FDL_ASSERT(FillOnRead, fill_i |-> read_valid_i)
  `FDL_ASSERT(FillTagValid, fill_i |-> fill_tag_i.valid)
  `FDL_ASSERT(TakeOnlyWithRoom, inv_take_o |-> epoch_room_i)
  `FDL_ASSERT(PassLength, inv_done_o |-> $past(pass_active_q) && !pass_active_q)
  `FDL_ASSERT_KNOWN(WalkerKnown, {pass_active_q, read_valid_q, walk_set_q})

endmodule
