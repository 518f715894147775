// Free-entry allocator over banks of one-port memories
//
// Every writer gets an entry in a bank of its own that no read of the cycle uses. The banks
// are set aside a cycle ahead in registers, from the banks the caller may read next and the
// banks each writer must avoid next, so a write request only drives the enables. Each bank
// keeps a registered candidate entry, which is the entry it hands out, and a bitmap of its
// other free entries.

`include "fdl_assert.svh"

module fdl_tx_bank_alloc #(
    parameter  int unsigned BANKS   = 8,
    parameter  int unsigned DEPTH   = 64,
    parameter  int unsigned WRITERS = 3,
    parameter  int unsigned FREES   = 2,
    // Each writer's next write avoids the bank set aside for it in this cycle
    parameter  bit          CHAINED = 1'b1,
    localparam int unsigned BankW   = $clog2(BANKS),
    localparam int unsigned IndexW  = $clog2(DEPTH),
    localparam int unsigned CountW  = $clog2(BANKS * DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [ BANKS-1:0] read_next_i,
    input  logic [ BANKS-1:0] avoid_i     [WRITERS],
    input  logic              want_i      [WRITERS],
    output logic              ready_o     [WRITERS],
    output logic              grant_o     [WRITERS],
    output logic [ BANKS-1:0] aside_o     [WRITERS],
    output logic [ BankW-1:0] bank_o      [WRITERS],
    output logic [IndexW-1:0] index_o     [WRITERS],
    output logic [IndexW-1:0] first_free_o[  BANKS],
    input  logic              free_valid_i[  FREES],
    input  logic [ BankW-1:0] free_bank_i [  FREES],
    input  logic [IndexW-1:0] free_index_i[  FREES],
    output logic [CountW-1:0] free_count_o
);

  // Free entries other than the candidate
  logic [DEPTH-1:0] rest_d[BANKS], rest_q[BANKS];
  logic [DEPTH-1:0] lowest[BANKS];
  logic [IndexW-1:0] rest_first[BANKS];
  logic [IndexW-1:0] cand_d[BANKS], cand_q[BANKS];
  logic [BANKS-1:0] cand_valid_d, cand_valid_q, bank_taken, bank_freed, more_free;
  logic [BANKS-1:0] two_rest, two_freed, kept, two_free;
  logic [BANKS-1:0] two_rest_q, any_rest_q, kept_q, freed_q, two_freed_q;
`ifndef SYNTHESIS
  logic [DEPTH-1:0] free_q[BANKS];
`endif
  logic [IndexW-1:0] freed_index[BANKS];
  logic [FREES-1:0] last_free;
  logic [BANKS-1:0] freed_to_candidate;
  logic [CountW-1:0] count_d, count_q;
  logic [$clog2(WRITERS+1)-1:0] taken_d, taken_q;

  // Banks set aside for the writers, one-hot or empty
  logic [BANKS-1:0] aside_d[WRITERS], aside_q[WRITERS];
  logic [BANKS-1:0] aside_any, open_next;

  // Bit i of the result is the OR of bits 0 to i
  function automatic logic [DEPTH-1:0] prefix_or(logic [DEPTH-1:0] bits);
    logic [DEPTH-1:0] result;
    result = bits;
    for (int unsigned level = 0; level < IndexW; level++) begin
      result = result | (result << (1 << level));
    end
    return result;
  endfunction

  // At least two bits set, by a tree of pairs
  function automatic logic two_or_more(logic [DEPTH-1:0] bits);
    logic [DEPTH-1:0] any, two;
    int unsigned width;
    any   = bits;
    two   = '0;
    width = DEPTH;
    for (int unsigned level = 0; level < IndexW; level++) begin
      for (int unsigned pair = 0; pair < DEPTH / 2; pair++) begin
        if (2 * pair < width) begin
          logic any_b, two_b;
          any_b = (2 * pair + 1 < width) ? any[2*pair+1] : 1'b0;
          two_b = (2 * pair + 1 < width) ? two[2*pair+1] : 1'b0;
          two[pair] = two[2*pair] | two_b | (any[2*pair] & any_b);
          any[pair] = any[2*pair] | any_b;
        end
      end
      width = (width + 1) / 2;
    end
    return two[0];
  endfunction

  // Lowest set bit at or after bit start, wrapping around, as a one-hot vector
  function automatic logic [BANKS-1:0] first_from(logic [BANKS-1:0] bits, int unsigned start);
    logic [2*BANKS-1:0] doubled;
    logic [BANKS-1:0] rotated, lowest_bit;
    doubled = {bits, bits} >> start;
    rotated = doubled[BANKS-1:0];
    lowest_bit = rotated & ~(rotated - 1'b1);
    doubled = {lowest_bit, lowest_bit} << start;
    return doubled[2*BANKS-1:BANKS];
  endfunction

  function automatic logic [BankW-1:0] bank_index(logic [BANKS-1:0] onehot);
    logic [BankW-1:0] index;
    index = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      index |= {BankW{onehot[bank]}} & BankW'(bank);
    end
    return index;
  endfunction

  // Next candidate of every bank: the lowest entry of the rest, isolated by a parallel prefix
  // and then encoded, so the search is a tree rather than a chain through every entry. The
  // rest leaves out the candidate itself, so the search starts at flops and needs no mask
  // from the candidate register, whose decode would load every entry. The candidate moves on
  // only when it is taken or invalid. A bank that finds nothing takes an entry freed in the
  // same cycle, so a freed entry is never handed out later than the bitmap shows it.
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_first
    assign lowest[bank] = rest_q[bank] & ~(prefix_or(rest_q[bank]) << 1);
    assign more_free[bank] = rest_q[bank] != '0;
    assign two_rest[bank] = two_or_more(rest_q[bank]);

    always_comb begin
      rest_first[bank] = '0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) begin
        rest_first[bank] |= {IndexW{lowest[bank][entry]}} & IndexW'(entry);
      end
    end

    always_comb begin
      cand_d[bank] = cand_q[bank];
      cand_valid_d[bank] = cand_valid_q[bank];
      if (bank_taken[bank] || !cand_valid_q[bank]) begin
        cand_d[bank] = rest_first[bank];
        cand_valid_d[bank] = more_free[bank];
        if (!more_free[bank] && bank_freed[bank]) begin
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
    `FDL_ASSERT(CandidateNotInRest, cand_valid_q[bank] |-> !rest_q[bank][cand_q[bank]])
    `FDL_ASSERT(FreeEntrySeen, !cand_valid_q[bank] && free_q[bank] != '0 |=> cand_valid_q[bank])
  end

  // A bank keeps a candidate into the next cycle when no writer can take it now, or when it
  // has a second free entry. Whether it has is worked out from registers, so the long
  // reduction over the entries stays off the bank choice. Entries freed in this cycle
  // therefore count only a cycle later.
  always_comb begin
    aside_any = '0;
    for (int unsigned writer = 0; writer < WRITERS; writer++) begin
      aside_any |= aside_q[writer];
    end
  end

  assign open_next = cand_valid_q & (~aside_any | two_free) & ~read_next_i;

  // Bank choice for the next cycle, writer 0 first, each writer starting from its own bank.
  // A writer keeps its bank whether it writes or not, which costs a write only when fewer
  // open banks than writers are left. Every writer lists its first candidates in its own
  // order, one more than the writers before it, and takes the first that none of them took.
  // The lists are built side by side, so only that last pick runs through the writers.
  always_comb begin
    logic [BANKS-1:0] used;
    used = '0;
    for (int unsigned writer = 0; writer < WRITERS; writer++) begin
      logic [BANKS-1:0] rest, option;
      logic found;
      rest = open_next & ~avoid_i[writer];
      if (CHAINED) begin
        rest &= ~aside_q[writer];
      end
      found = 1'b0;
      aside_d[writer] = '0;
      for (int unsigned rank = 0; rank <= writer; rank++) begin
        option = first_from(rest, (writer * BANKS) / WRITERS);
        rest &= ~option;
        if (!found && option != '0 && (option & used) == '0) begin
          found = 1'b1;
          aside_d[writer] = option;
        end
      end
      used |= aside_d[writer];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aside_q <= '{default: '0};
    end else begin
      aside_q <= aside_d;
    end
  end

  for (genvar writer = 0; writer < WRITERS; writer++) begin : gen_writer
    assign ready_o[writer] = aside_q[writer] != '0;
    assign grant_o[writer] = want_i[writer] && ready_o[writer];
    assign aside_o[writer] = aside_q[writer];
    assign bank_o[writer]  = bank_index(aside_q[writer]);
    assign index_o[writer] = cand_q[bank_o[writer]];
  end

  // Takes of each bank
  always_comb begin
    int unsigned taken;
    taken = 0;
    bank_taken = '0;
    for (int unsigned writer = 0; writer < WRITERS; writer++) begin
      if (grant_o[writer]) begin
        bank_taken |= aside_q[writer];
        taken++;
      end
    end
    taken_d = ($clog2(WRITERS + 1))'(taken);
  end

  // Frees of each bank
  always_comb begin
    bank_freed  = '0;
    two_freed   = '0;
    freed_index = '{default: '0};
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned port = 0; port < FREES; port++) begin
        if (free_valid_i[port] && free_bank_i[port] == BankW'(bank)) begin
          two_freed[bank] |= bank_freed[bank];
          bank_freed[bank]  = 1'b1;
          freed_index[bank] = free_index_i[port];
        end
      end
    end
  end

  // The last free of a bank is the one that an empty bank takes as its candidate
  always_comb begin
    for (int unsigned port = 0; port < FREES; port++) begin
      last_free[port] = free_valid_i[port];
      for (int unsigned later = port + 1; later < FREES; later++) begin
        if (free_valid_i[later] && free_bank_i[later] == free_bank_i[port]) begin
          last_free[port] = 1'b0;
        end
      end
    end
  end

  assign freed_to_candidate = (bank_taken | ~cand_valid_q) & ~more_free;

  // Bitmaps and occupancy. A new candidate leaves the rest.
  always_comb begin
    int unsigned returned;
    rest_d   = rest_q;
    returned = 0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if ((bank_taken[bank] || !cand_valid_q[bank]) && more_free[bank]) begin
        rest_d[bank] &= ~lowest[bank];
      end
    end
    for (int unsigned port = 0; port < FREES; port++) begin
      if (free_valid_i[port]) begin
        if (!(last_free[port] && freed_to_candidate[free_bank_i[port]])) begin
          rest_d[free_bank_i[port]][free_index_i[port]] = 1'b1;
        end
        returned++;
      end
    end
    count_d = count_q + CountW'(returned) - CountW'(taken_q);
  end

  // Whether a bank has two free entries is counted from parts registered in the cycle before:
  // the rest, the candidate if it stayed, and the frees, which never hit a free entry. The
  // reduction over the entries and the late takes and frees then meet only behind the flops.
  assign kept = cand_valid_q & ~bank_taken;
  assign two_free = two_rest_q | two_freed_q | (any_rest_q & (kept_q | freed_q)) |
      (kept_q & freed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        rest_q[bank] <= {{(DEPTH - 1) {1'b1}}, 1'b0};
      end
      two_rest_q <= '1;
      any_rest_q <= '0;
      kept_q <= '0;
      freed_q <= '0;
      two_freed_q <= '0;
      count_q <= CountW'(BANKS * DEPTH);
      taken_q <= '0;
    end else begin
      rest_q <= rest_d;
      two_rest_q <= two_rest;
      any_rest_q <= more_free;
      kept_q <= kept;
      freed_q <= bank_freed;
      two_freed_q <= two_freed;
      count_q <= count_d;
      taken_q <= taken_d;
    end
  end

  // Entries taken are counted a cycle late, to keep the adder off the write requests
  assign free_count_o = count_q - CountW'(taken_q);
  assign first_free_o = cand_q;

  // Allocation and release stay consistent
`ifndef SYNTHESIS
  int unsigned bitmap_count;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_free_bitmap
    assign free_q[bank] = rest_q[bank] |
        ({DEPTH{cand_valid_q[bank]}} & (DEPTH'(1) << cand_q[bank]));
  end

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
    `FDL_ASSERT(AsideOneHot, $onehot0(aside_q[writer]))
    `FDL_ASSERT(GrantFree,
                grant_o[writer] |-> cand_valid_q[bank_o[writer]] &&
                free_q[bank_o[writer]][index_o[writer]] && !avoid_i[writer][bank_o[writer]])
    for (genvar other = writer + 1; other < WRITERS; other++) begin : gen_apart
      `FDL_ASSERT(AsideApart, (aside_q[writer] & aside_q[other]) == '0)
    end
  end
  `FDL_ASSERT(CountMatches, bitmap_count == int'(free_count_o))
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_two_check
    `FDL_ASSERT(TwoFreeMatches, two_free[bank] == ($countones(free_q[bank]) >= 2))
  end

endmodule
