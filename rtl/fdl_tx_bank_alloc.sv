// Free-entry allocator over banks of one-port memories
//
// Every writer gets an entry in its own bank, avoiding the banks that are read this cycle
// and any bank the writer must not use, so the writes and reads of one cycle never meet
// on one macro. Each bank keeps a free bitmap and a registered candidate entry, found a
// cycle ahead, which is the entry it hands out. Banks are set aside for every writer
// whether it writes or not, so the choice never waits for the write requests, which
// arrive late in the cycle.

`include "fdl_assert.svh"

module fdl_tx_bank_alloc #(
    parameter  int unsigned BANKS   = 8,
    parameter  int unsigned DEPTH   = 64,
    parameter  int unsigned WRITERS = 3,
    parameter  int unsigned FREES   = 2,
    localparam int unsigned BankW   = $clog2(BANKS),
    localparam int unsigned IndexW  = $clog2(DEPTH),
    localparam int unsigned CountW  = $clog2(BANKS * DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [ BANKS-1:0] blocked_i,
    input  logic [ BANKS-1:0] avoid_i     [WRITERS],
    input  logic              want_i      [WRITERS],
    output logic              spare_o,
    output logic              grant_o     [WRITERS],
    output logic              found_o     [WRITERS],
    output logic [ BankW-1:0] bank_o      [WRITERS],
    output logic [IndexW-1:0] index_o     [WRITERS],
    output logic [IndexW-1:0] first_free_o[  BANKS],
    input  logic              free_valid_i[  FREES],
    input  logic [ BankW-1:0] free_bank_i [  FREES],
    input  logic [IndexW-1:0] free_index_i[  FREES],
    output logic [CountW-1:0] free_count_o
);

  logic [DEPTH-1:0] free_d[BANKS], free_q[BANKS];
  logic [DEPTH-1:0] avail[BANKS], lowest[BANKS];
  logic [IndexW-1:0] avail_first[BANKS];
  logic [IndexW-1:0] cand_d[BANKS], cand_q[BANKS];
  logic [BANKS-1:0] cand_valid_d, cand_valid_q, bank_taken, bank_freed;
  logic [IndexW-1:0] freed_index[BANKS];
  logic [CountW-1:0] count_d, count_q;
  logic [$clog2(WRITERS+1)-1:0] taken_d, taken_q;

  // Bit i of the result is the OR of bits 0 to i
  function automatic logic [DEPTH-1:0] prefix_or(logic [DEPTH-1:0] bits);
    logic [DEPTH-1:0] result;
    result = bits;
    for (int unsigned level = 0; level < IndexW; level++) begin
      result = result | (result << (1 << level));
    end
    return result;
  endfunction

  // Next candidate of every bank: the lowest free entry other than the current candidate,
  // isolated by a parallel prefix and then encoded, so the search is a tree rather than a
  // chain through every entry. The candidate moves on only when it is taken or invalid. A
  // bank that finds nothing takes an entry freed in the same cycle, so a freed entry is
  // never handed out later than the bitmap shows it.
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_first
    assign avail[bank] = free_q[bank] &
        ~({DEPTH{cand_valid_q[bank]}} & (DEPTH'(1) << cand_q[bank]));
    assign lowest[bank] = avail[bank] & ~(prefix_or(avail[bank]) << 1);

    always_comb begin
      avail_first[bank] = '0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        avail_first[bank] |= {IndexW{lowest[bank][entry]}} & IndexW'(entry);
      end
    end

    always_comb begin
      cand_d[bank] = cand_q[bank];
      cand_valid_d[bank] = cand_valid_q[bank];
      if (bank_taken[bank] || !cand_valid_q[bank]) begin
        cand_d[bank] = avail_first[bank];
        cand_valid_d[bank] = avail[bank] != '0;
        if (avail[bank] == '0 && bank_freed[bank]) begin
          cand_d[bank] = freed_index[bank];
          cand_valid_d[bank] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_q[bank] <= '0;
        cand_valid_q[bank] <= 1'b1;
      end else begin
        cand_q[bank] <= cand_d[bank];
        cand_valid_q[bank] <= cand_valid_d[bank];
      end
    end

    `FDL_ASSERT(LowestOneHot, $onehot0(lowest[bank]))
    `FDL_ASSERT(CandidateFree, cand_valid_q[bank] |-> free_q[bank][cand_q[bank]])
    `FDL_ASSERT(FreeEntrySeen, !cand_valid_q[bank] && free_q[bank] != '0 |=> cand_valid_q[bank])
  end

  // Enough open banks that even the last writer finds one, whatever the others want
  assign spare_o = $countones(cand_valid_q & ~blocked_i) >= WRITERS;

  // Bank choice, writer 0 first, each writer starting from its own bank. A writer that does
  // not write still keeps its bank from the writers after it, which costs a write only when
  // fewer open banks than writers are left.
  always_comb begin
    logic [BANKS-1:0] used;
    used = '0;
    for (int unsigned writer = 0; writer < WRITERS; writer++) begin
      logic [BANKS-1:0] candidates;
      logic found;
      int unsigned start;
      candidates = cand_valid_q & ~blocked_i & ~avoid_i[writer] & ~used;
      start = (writer * BANKS) / WRITERS;
      found = 1'b0;
      bank_o[writer] = '0;
      for (int unsigned step = 0; step < BANKS; step++) begin
        logic [BankW-1:0] bank;
        bank = BankW'((start + step) % BANKS);
        if (!found && candidates[bank]) begin
          found = 1'b1;
          bank_o[writer] = bank;
        end
      end
      found_o[writer] = found;
      grant_o[writer] = want_i[writer] && found;
      index_o[writer] = cand_q[bank_o[writer]];
      if (found) begin
        used[bank_o[writer]] = 1'b1;
      end
    end
  end

  // Bitmaps and occupancy
  always_comb begin
    int unsigned taken, returned;
    free_d = free_q;
    taken = 0;
    returned = 0;
    bank_taken = '0;
    bank_freed = '0;
    freed_index = '{default: '0};
    for (int unsigned writer = 0; writer < WRITERS; writer++) begin
      if (grant_o[writer]) begin
        bank_taken[bank_o[writer]] = 1'b1;
        taken++;
      end
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (bank_taken[bank]) begin
        free_d[bank][cand_q[bank]] = 1'b0;
      end
    end
    for (int unsigned port = 0; port < FREES; port++) begin
      if (free_valid_i[port]) begin
        free_d[free_bank_i[port]][free_index_i[port]] = 1'b1;
        bank_freed[free_bank_i[port]] = 1'b1;
        freed_index[free_bank_i[port]] = free_index_i[port];
        returned++;
      end
    end
    taken_d = ($clog2(WRITERS + 1))'(taken);
    count_d = count_q + CountW'(returned) - CountW'(taken_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        free_q[bank] <= '1;
      end
      count_q <= CountW'(BANKS * DEPTH);
      taken_q <= '0;
    end else begin
      free_q  <= free_d;
      count_q <= count_d;
      taken_q <= taken_d;
    end
  end

  // Entries taken are counted a cycle late, to keep the adder off the bank choice
  assign free_count_o = count_q - CountW'(taken_q);
  assign first_free_o = cand_q;

  // Allocation and release stay consistent
`ifndef SYNTHESIS
  int unsigned bitmap_count;
  always_comb begin
    bitmap_count = 0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bitmap_count += $countones(free_q[bank]);
    end
  end
`endif

  for (genvar port = 0; port < FREES; port++) begin : gen_free_check
    `FDL_ASSERT(FreeOnlyTaken,
                free_valid_i[port] |-> !free_q[free_bank_i[port]][free_index_i[port]])
  end
  for (genvar writer = 0; writer < WRITERS; writer++) begin : gen_grant_check
    `FDL_ASSERT(GrantFree,
                grant_o[writer] |-> free_q[bank_o[writer]][index_o[writer]] &&
                !blocked_i[bank_o[writer]] && !avoid_i[writer][bank_o[writer]])
  end
  `FDL_ASSERT(CountMatches, bitmap_count == int'(free_count_o))

endmodule
