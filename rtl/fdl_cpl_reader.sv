// R beat sequencer: reads each released tag's lines in pick order
//
// Released tags arrive as work entries in the order the tracker picked them,
// which is AXI ID order within every ID. Each entry gives one beat per line,
// read from the completion buffer unless the entry failed, and the beats pass
// through a small output FIFO to the R channel. A read is issued only when the
// FIFO has room for it, so the buffer never holds data for a stalled beat.

`include "fdl_assert.svh"

module fdl_cpl_reader #(
    parameter int unsigned NUM_TAGS = fdl_pkg::NUM_TAGS,
    parameter int unsigned TagIdxW = $clog2(NUM_TAGS),
    parameter int unsigned WORK_DEPTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Released tags
    input  logic                               work_valid_i,
    input  logic [                TagIdxW-1:0] work_tag_i,
    input  logic [      fdl_pkg::AXI_ID_W-1:0] work_id_i,
    input  logic [fdl_dma_pkg::BEAT_CNT_W-1:0] work_beats_m1_i,
    input  logic                               work_last_i,
    input  logic                               work_err_i,
    output logic [   $clog2(WORK_DEPTH+1)-1:0] work_count_o,

    // Completion buffer read port
    output logic                       rd_valid_o,
    input  logic                       rd_ready_i,
    output logic [        TagIdxW-1:0] rd_tag_o,
    output logic                       rd_slot_o,
    input  logic [fdl_pkg::LINE_W-1:0] rd_data_i,

    // Last beat of a tag accepted on R
    output logic               done_valid_o,
    output logic [TagIdxW-1:0] done_tag_o,

    output logic [  fdl_pkg::AXI_ID_W-1:0] s_axi_rid_o,
    output logic [fdl_pkg::AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic [                    1:0] s_axi_rresp_o,
    output logic                           s_axi_rlast_o,
    output logic                           s_axi_rvalid_o,
    input  logic                           s_axi_rready_i
);

  import fdl_pkg::*;
  import fdl_dma_pkg::*;

  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [TagIdxW-1:0]    tag;
    logic [AXI_ID_W-1:0]   id;
    logic [BEAT_CNT_W-1:0] beats_m1;
    logic                  last;
    logic                  err;
  } work_t;

  typedef struct packed {
    logic [TagIdxW-1:0]  tag;
    logic                done;
    logic [AXI_ID_W-1:0] id;
    logic [LINE_W-1:0]   data;
    logic [1:0]          resp;
    logic                last;
  } beat_t;

  work_t work_in, work_head;
  logic work_in_ready, work_head_valid, work_pop;
  logic [BEAT_CNT_W-1:0] beat_q;
  logic entry_end;
  logic issue;
  logic space;
  logic [OutCountW-1:0] out_count;
  logic out_in_ready;
  beat_t out_in, out_head;

  logic beat_valid_q;
  logic beat_err_q;
  logic beat_rlast_q;
  logic beat_done_q;
  logic [AXI_ID_W-1:0] beat_id_q;
  logic [TagIdxW-1:0] beat_tag_q;

  assign work_in = '{
          tag: work_tag_i,
          id: work_id_i,
          beats_m1: work_beats_m1_i,
          last: work_last_i,
          err: work_err_i
      };

  fdl_fifo #(
      .WIDTH($bits(work_t)),
      .DEPTH(WORK_DEPTH)
  ) u_work (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (work_valid_i),
      .in_ready_o (work_in_ready),
      .in_data_i  (work_in),
      .out_valid_o(work_head_valid),
      .out_ready_i(work_pop),
      .out_data_o (work_head),
      .count_o    (work_count_o)
  );

  // Beat issue
  assign space = (out_count + OutCountW'(beat_valid_q)) < OutCountW'(OutDepth);
  assign rd_valid_o = work_head_valid && !work_head.err && space;
  assign rd_tag_o = work_head.tag;
  assign rd_slot_o = beat_q[0];
  assign issue = work_head_valid && space && (work_head.err || rd_ready_i);
  assign entry_end = beat_q == work_head.beats_m1;
  assign work_pop = issue && entry_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      beat_valid_q <= 1'b0;
      beat_err_q   <= 1'b0;
      beat_rlast_q <= 1'b0;
      beat_done_q  <= 1'b0;
      beat_id_q    <= '0;
      beat_tag_q   <= '0;
    end else begin
      if (issue) begin
        beat_q <= entry_end ? '0 : beat_q + 1'b1;
      end
      beat_valid_q <= issue;
      if (issue) begin
        beat_err_q   <= work_head.err;
        beat_rlast_q <= work_head.last && entry_end;
        beat_done_q  <= entry_end;
        beat_id_q    <= work_head.id;
        beat_tag_q   <= work_head.tag;
      end
    end
  end

  // Output FIFO
  assign out_in = '{
          tag: beat_tag_q,
          done: beat_done_q,
          id: beat_id_q,
          data: beat_err_q ? '0 : rd_data_i,
          resp: beat_err_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY,
          last: beat_rlast_q
      };

  fdl_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_valid_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(s_axi_rvalid_o),
      .out_ready_i(s_axi_rready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign s_axi_rid_o   = out_head.id;
  assign s_axi_rdata_o = out_head.data;
  assign s_axi_rresp_o = out_head.resp;
  assign s_axi_rlast_o = out_head.last;

  assign done_valid_o  = s_axi_rvalid_o && s_axi_rready_i && out_head.done;
  assign done_tag_o    = out_head.tag;

  `FDL_ASSERT(WorkNeverDropped, work_valid_i |-> work_in_ready)
  `FDL_ASSERT(OutNeverDropped, beat_valid_q |-> out_in_ready)
  `FDL_ASSERT(RStable, s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable(out_head))
  `FDL_ASSERT_KNOWN(RValidKnown, s_axi_rvalid_o)

endmodule
