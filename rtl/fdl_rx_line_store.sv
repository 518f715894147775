// Receive buffer line store: the 256 payload lines in four banks of one-port
// RAM, each with its list of free lines, and the chains that link the lines of
// a TLP. The two dispatch engines read a line a cycle each, the non-posted
// engine first when both want one bank. A granted read is registered before it
// reaches its bank, so the banks being read are known from flops when the
// lines arriving in the same cycle are placed in two other banks.

`include "fdl_assert.svh"

module fdl_rx_line_store
  import fdl_pkg::*;
  import fdl_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Free lines, taken at allocation, and the banks being read
    output logic [RX_LINE_BANKS-1:0]                     line_free_empty_o,
    output logic [RX_LINE_BANKS-1:0][RX_LINE_ADDR_W-1:0] line_free_index_o,
    input  logic [RX_LINE_BANKS-1:0]                     line_free_pop_i,
    output logic [RX_LINE_BANKS-1:0]                     line_bank_read_o,

    // Arriving lines, one per lane, into the free line at the head of the bank's list
    input logic [1:0]                     write_i,
    input logic [1:0][RX_LINE_BANK_W-1:0] write_bank_i,
    input logic [1:0][        LINE_W-1:0] write_data_i,

    // Chains: a line that continues a TLP is linked behind the lane's last line
    input logic [1:0]                    chain_i,
    input logic [1:0][RX_LINE_IDX_W-1:0] chain_from_i,
    input logic [1:0][RX_LINE_IDX_W-1:0] chain_to_i,

    // Engine reads, posted side first
    input  logic [             1:0]                    line_req_i,
    input  logic [             1:0][RX_LINE_IDX_W-1:0] line_idx_i,
    output logic [             1:0]                    line_gnt_o,
    output logic [RX_LINE_BANKS-1:0][        LINE_W-1:0] line_rdata_o,

    // Links of the line each engine is on and of the first lines at its
    // queue heads
    input  logic [1:0][RX_LINE_IDX_W-1:0]              follow_idx_i,
    output logic [1:0][RX_LINE_IDX_W-1:0]              follow_next_o,
    input  logic [1:0][NUM_VCS-1:0][RX_LINE_IDX_W-1:0] first_idx_i,
    output logic [1:0][NUM_VCS-1:0][RX_LINE_IDX_W-1:0] first_next_o
);

  localparam int unsigned LineFreeCountW = $clog2(RX_LINE_BANK_DEPTH + 1);
  localparam int unsigned SidePosted = 0;
  localparam int unsigned SideNonPosted = 1;

  logic [RX_LINE_BANKS-1:0] line_free_empty;
  logic [RX_LINE_BANKS-1:0][RX_LINE_ADDR_W-1:0] line_free_index;
  logic [RX_LINE_BANKS-1:0] line_free_pop;
  logic [RX_LINE_BANKS-1:0] line_free_push;
  logic [RX_LINE_BANKS-1:0][RX_LINE_ADDR_W-1:0] line_free_push_index;
  logic [RX_LINE_BANKS-1:0][LineFreeCountW-1:0] unused_line_free_count;
  logic [RX_LINE_BANKS-1:0] line_bank_read;
  logic write0, write1;
  logic [RX_LINE_BANK_W-1:0] line_bank0, line_bank1;
  logic [1:0] line_req;
  logic [1:0][RX_LINE_IDX_W-1:0] line_idx;
  logic [1:0] line_gnt;
  logic [1:0] read_valid_q;
  logic [1:0][RX_LINE_IDX_W-1:0] read_idx_q;
  logic [1:0][RX_LINE_BANK_W-1:0] read_bank;
  logic [RX_LINE_BANKS-1:0][LINE_W-1:0] line_rdata;

  assign line_free_empty_o = line_free_empty;
  assign line_free_index_o = line_free_index;
  assign line_free_pop = line_free_pop_i;
  assign line_bank_read_o = line_bank_read;
  assign write0 = write_i[0];
  assign write1 = write_i[1];
  assign line_bank0 = write_bank_i[0];
  assign line_bank1 = write_bank_i[1];
  assign line_req = line_req_i;
  assign line_idx = line_idx_i;
  assign line_gnt_o = line_gnt;
  assign line_rdata_o = line_rdata;

  // ---------------------------------------------------------------------------
  // Payload line chains. The lanes carry different TLPs, so their two links
  // never name the same line. A link is written the cycle after its line
  // arrives, to keep the allocation off the 256 link registers. The engines
  // follow a chain only after the TLP's record is read, which is later.
  logic [RX_LINE_IDX_W-1:0] next_line_q[RX_DATA_CREDITS];
  logic [1:0] chain_valid_q;
  logic [1:0][RX_LINE_IDX_W-1:0] chain_from_q;
  logic [1:0][RX_LINE_IDX_W-1:0] chain_to_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q <= '0;
    end else begin
      chain_valid_q <= chain_i;
    end
  end

  always_ff @(posedge clk_i) begin
    chain_from_q <= chain_from_i;
    chain_to_q   <= chain_to_i;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (chain_valid_q[lane]) begin
        next_line_q[chain_from_q[lane]] <= chain_to_q[lane];
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : gen_next
    assign follow_next_o[s] = next_line_q[follow_idx_i[s]];
    for (genvar v = 0; v < NUM_VCS; v++) begin : gen_vc
      assign first_next_o[s][v] = next_line_q[first_idx_i[s][v]];
    end
  end

  // ---------------------------------------------------------------------------
  // Reads and writes

  // The two engines share the banks between them, the non-posted engine
  // first. A granted read is registered and reaches its bank a cycle later,
  // and the line is freed then.
  always_comb begin
    logic [RX_LINE_BANK_W-1:0] np_bank;
    logic [RX_LINE_BANK_W-1:0] p_bank;
    np_bank = line_idx[SideNonPosted][RX_LINE_BANK_W-1:0];
    p_bank = line_idx[SidePosted][RX_LINE_BANK_W-1:0];
    line_gnt[SideNonPosted] = line_req[SideNonPosted];
    line_gnt[SidePosted] = line_req[SidePosted] && !(line_gnt[SideNonPosted] && np_bank == p_bank);
  end

  // The banks of the granted reads are also kept one-hot, ready for the
  // allocation of the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= '0;
      line_bank_read <= '0;
    end else begin
      read_valid_q   <= line_gnt;
      line_bank_read <= '0;
      for (int unsigned s = 0; s < 2; s++) begin
        if (line_gnt[s]) begin
          line_bank_read[line_idx[s][RX_LINE_BANK_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_idx_q <= line_idx;
  end

  always_comb begin
    line_free_push = '0;
    line_free_push_index = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      read_bank[s] = read_idx_q[s][RX_LINE_BANK_W-1:0];
      if (read_valid_q[s]) begin
        line_free_push[read_bank[s]] = 1'b1;
        line_free_push_index[read_bank[s]] = read_idx_q[s][RX_LINE_IDX_W-1:RX_LINE_BANK_W];
      end
    end
  end

  for (genvar b = 0; b < RX_LINE_BANKS; b++) begin : gen_line_bank
    logic [RX_LINE_ADDR_W-1:0] line_addr;
    logic write_sel;
    logic write_lane;
    logic read_sel;
    logic read_side;
    assign write_lane = write1 && line_bank1 == RX_LINE_BANK_W'(b);
    assign write_sel = write_lane || (write0 && line_bank0 == RX_LINE_BANK_W'(b));
    assign read_side = read_valid_q[SideNonPosted] && read_bank[SideNonPosted] == RX_LINE_BANK_W'(b);
    assign read_sel = read_side
        || (read_valid_q[SidePosted] && read_bank[SidePosted] == RX_LINE_BANK_W'(b));
    assign line_addr = read_sel ? read_idx_q[read_side][RX_LINE_IDX_W-1:RX_LINE_BANK_W]
        : line_free_index[b];

    fdl_rx_free_list #(
        .DEPTH(RX_LINE_BANK_DEPTH)
    ) u_line_free (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (line_free_push[b]),
        .push_index_i(line_free_push_index[b]),
        .pop_i       (line_free_pop[b]),
        .pop_index_o (line_free_index[b]),
        .empty_o     (line_free_empty[b]),
        .count_o     (unused_line_free_count[b])
    );

    fdl_ram_1p #(
        .WIDTH(LINE_W),
        .DEPTH(RX_LINE_BANK_DEPTH)
    ) u_line_ram (
        .clk_i  (clk_i),
        .req_i  (write_sel || read_sel),
        .we_i   (write_sel),
        .addr_i (line_addr),
        .wdata_i(write_lane ? write_data_i[1] : write_data_i[0]),
        .rdata_o(line_rdata[b])
    );

    `FDL_ASSERT(ReadAvoidsLineWrite, !(write_sel && read_sel))
    `FDL_ASSERT(
        OneLineWritePerBank,
        !(write0 && write1 && line_bank0 == RX_LINE_BANK_W'(b) && line_bank1 == RX_LINE_BANK_W'(b)))
  end

  `FDL_ASSERT(OneReadPerBank, read_valid_q == 2'b11 |-> read_bank[0] != read_bank[1])
  `FDL_COVER(TwoWritesTwoReads, write0 && write1 && read_valid_q == 2'b11)

endmodule
