// Receive flit checker
//
// Every flit from the PHY is deinterleaved, registered and checked against its
// CRC two cycles later, and a flit with an uncorrectable FEC group or a CRC
// mismatch is bad whatever its header says. Good flits hand their ack, nak and
// credit update to the local units, and the sequence check decides which
// payload flits enter the hold buffer and which ack or nak the local framer
// sends. The nak rules follow the replay protocol of the specification.

`include "fdl_assert.svh"

module fdl_rx_flit_checker
  import fdl_pkg::*;
#(
    parameter int unsigned HOLD_FLITS = fdl_pkg::HOLD_DEPTH
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            phy_rx_valid_i,
    input  logic           [    FLIT_W-1:0] phy_rx_flit_i,
    input  logic           [FEC_GROUPS-1:0] phy_rx_fec_corrected_i,
    input  logic           [FEC_GROUPS-1:0] phy_rx_fec_uncorrectable_i,
    input  logic                            link_down_i,
    output ack_info_t                       ack_info_o,
    input  logic                            ack_taken_i,
    output logic                            rx_ack_valid_o,
    output ack_info_t                       rx_ack_o,
    output logic                            rx_cu_valid_o,
    output credit_update_t                  rx_cu_o,
    output logic                            rx_flit_good_o,
    output logic                            flit_valid_o,
    output flit_body_t                      flit_o,
    input  logic                            flit_ready_i,
    output stat_vec_t                       stat_o
);

  localparam int unsigned CheckedW = FEC_DATA_BYTES * 8;
  localparam int unsigned HoldIndexW = $clog2(HOLD_FLITS);
  localparam int unsigned Group1Base = 86;
  localparam int unsigned Group2Base = 171;
  localparam logic [SEQ_W-1:0] HalfSeqSpace = SEQ_W'(SEQ_MOD / 2);

  typedef enum logic [1:0] {
    RX_ACKING    = 2'd0,
    RX_SELECTIVE = 2'd1,
    RX_GO_BACK   = 2'd2
  } rx_mode_e;

  // Deinterleave
  logic [CheckedW-1:0] logical_flit;

  always_comb begin
    for (int b = 0; b < int'(FEC_DATA_BYTES); b++) begin
      int unsigned wire_byte;
      unique case (b % 3)
        0: wire_byte = b / 3;
        1: wire_byte = Group1Base + b / 3;
        default: wire_byte = Group2Base + b / 3;
      endcase
      logical_flit[8*b+:8] = phy_rx_flit_i[8*wire_byte+:8];
    end
  end

  // Input register
  logic in_valid_q;
  logic [CheckedW-1:0] in_flit_q;
  logic in_uncorrectable_q;
  logic in_corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q     <= 1'b0;
      in_corrected_q <= '0;
    end else begin
      in_valid_q     <= phy_rx_valid_i && !link_down_i;
      in_corrected_q <= phy_rx_valid_i && !link_down_i && |phy_rx_fec_corrected_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phy_rx_valid_i) begin
      in_flit_q          <= logical_flit;
      in_uncorrectable_q <= |phy_rx_fec_uncorrectable_i;
    end
  end

  // CRC and the two stages beside it
  logic crc_valid;
  logic [CRC_W-1:0] crc_calc;
  logic stage1_valid_q, stage2_valid_q;
  logic [CheckedW-1:0] stage1_flit_q, stage2_flit_q;
  logic stage1_uncorrectable_q, stage2_uncorrectable_q;

  fdl_crc64 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_q),
      .data_i (in_flit_q[CRC_COVER_W-1:0]),
      .valid_o(crc_valid),
      .crc_o  (crc_calc)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= in_valid_q && !link_down_i;
      stage2_valid_q <= stage1_valid_q && !link_down_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      stage1_flit_q          <= in_flit_q;
      stage1_uncorrectable_q <= in_uncorrectable_q;
    end
    if (stage1_valid_q) begin
      stage2_flit_q          <= stage1_flit_q;
      stage2_uncorrectable_q <= stage1_uncorrectable_q;
    end
  end

  // CRC compare, the received value is big-endian
  logic [CRC_W-1:0] crc_received;
  flit_hdr_t stage2_hdr;
  logic stage2_crc_error, stage2_bad_type;

  always_comb begin
    for (int b = 0; b < int'(CRC_BYTES); b++) begin
      crc_received[CRC_W-8-8*b+:8] = stage2_flit_q[8*(CRC_OFFSET+b)+:8];
    end
  end

  assign stage2_hdr = flit_hdr_t'(stage2_flit_q[FLIT_HDR_W-1:0]);
  assign stage2_crc_error = (crc_calc != crc_received);
  assign stage2_bad_type = (stage2_hdr.flit_type != FLIT_PAYLOAD) &&
      (stage2_hdr.flit_type != FLIT_NOP);

  // Decision stage
  logic check_valid_q, check_bad_q, check_crc_error_q;
  flit_hdr_t check_hdr_q;
  logic [TLP_SPACE_W-1:0] check_tlp_space_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= stage2_valid_q && !link_down_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage2_valid_q) begin
      check_bad_q       <= stage2_uncorrectable_q || stage2_crc_error || stage2_bad_type;
      check_crc_error_q <= stage2_crc_error;
      check_hdr_q       <= stage2_hdr;
      check_tlp_space_q <= stage2_flit_q[8*TLP_SPACE_OFFSET+:TLP_SPACE_W];
    end
  end

  // Sequence check
  rx_mode_e mode_d, mode_q;
  logic [SEQ_W-1:0] expected_d, expected_q;
  logic [SEQ_W-1:0] hold_next_d, hold_next_q;
  logic nak_id_d, nak_id_q;
  logic nak_sent_d, nak_sent_q;
  logic [SEQ_W-1:0] release_seq, ahead, held, hold_span;
  logic forward, room;
  logic store, new_snak, new_gbn, duplicate, hold_full;
  logic check_good, check_payload;

  assign check_good = check_valid_q && !check_bad_q;
  assign check_payload = (check_hdr_q.flit_type == FLIT_PAYLOAD);
  assign ahead = check_hdr_q.seq - expected_q;
  assign forward = (ahead < HalfSeqSpace);
  assign held = hold_next_q - expected_q;
  assign hold_span = check_hdr_q.seq - release_seq;
  assign room = (int'(hold_span) < int'(HOLD_FLITS));

  always_comb begin
    mode_d      = mode_q;
    expected_d  = expected_q;
    hold_next_d = hold_next_q;
    nak_id_d    = nak_id_q;
    nak_sent_d  = nak_sent_q;
    store       = 1'b0;
    new_snak    = 1'b0;
    new_gbn     = 1'b0;
    duplicate   = 1'b0;
    hold_full   = 1'b0;

    if (check_valid_q && check_bad_q) begin
      unique case (mode_q)
        RX_ACKING: new_snak = 1'b1;
        RX_SELECTIVE: new_gbn = 1'b1;
        default: ;
      endcase
    end else if (check_good && check_payload) begin
      if (!forward) begin
        duplicate = 1'b1;
      end else begin
        unique case (mode_q)
          RX_ACKING: begin
            if (ahead == '0 && room) begin
              store      = 1'b1;
              expected_d = expected_q + 1'b1;
            end else if (ahead == SEQ_W'(1) && room) begin
              store    = 1'b1;
              new_snak = 1'b1;
            end else begin
              new_gbn   = 1'b1;
              hold_full = !room;
            end
          end
          RX_SELECTIVE: begin
            if (ahead == '0 && room) begin
              store      = 1'b1;
              expected_d = hold_next_q;
              mode_d     = RX_ACKING;
            end else if (ahead != '0 && ahead < held) begin
              duplicate = 1'b1;
            end else if (ahead == held && room) begin
              store       = 1'b1;
              hold_next_d = hold_next_q + 1'b1;
            end else begin
              new_gbn   = 1'b1;
              hold_full = !room && (ahead == '0 || ahead == held);
            end
          end
          default: begin
            // A replay that still finds no room asks for the same flit again
            if (ahead == '0) begin
              if (room) begin
                store      = 1'b1;
                expected_d = expected_q + 1'b1;
                mode_d     = RX_ACKING;
              end else begin
                new_gbn   = 1'b1;
                hold_full = 1'b1;
              end
            end
          end
        endcase
      end
    end else if (check_good && forward) begin
      // A NOP carries the next sequence the peer will send
      unique case (mode_q)
        RX_ACKING: begin
          new_snak = (ahead == SEQ_W'(1));
          new_gbn  = (ahead > SEQ_W'(1));
        end
        RX_SELECTIVE: new_gbn = (ahead > held);
        default: ;
      endcase
    end

    if (new_snak) begin
      mode_d      = RX_SELECTIVE;
      hold_next_d = expected_q + SEQ_W'(1) + SEQ_W'(store);
    end
    if (new_gbn) begin
      mode_d = RX_GO_BACK;
    end

    // A nak that no header has carried yet is replaced under the same
    // identifier, so the far end never sees the identifier come back. A header
    // stamped in this cycle counts as carrying the current identifier, or a
    // repeated go-back-N nak could share it and be ignored.
    if (new_snak || new_gbn) begin
      nak_id_d   = (nak_sent_q || ack_taken_i) ? !nak_id_q : nak_id_q;
      nak_sent_d = 1'b0;
    end else begin
      nak_sent_d = nak_sent_q || ack_taken_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q      <= RX_ACKING;
      expected_q  <= '0;
      hold_next_q <= '0;
      nak_id_q    <= 1'b0;
      nak_sent_q  <= 1'b1;
    end else if (link_down_i) begin
      mode_q      <= RX_ACKING;
      expected_q  <= '0;
      hold_next_q <= '0;
      nak_id_q    <= 1'b0;
      nak_sent_q  <= 1'b1;
    end else begin
      mode_q      <= mode_d;
      expected_q  <= expected_d;
      hold_next_q <= hold_next_d;
      nak_id_q    <= nak_id_d;
      nak_sent_q  <= nak_sent_d;
    end
  end

  always_comb begin
    ack_info_o.ack_seq = expected_q;
    ack_info_o.nak_id  = nak_id_q;
    unique case (mode_q)
      RX_SELECTIVE: ack_info_o.ack_type = ACK_SNAK;
      RX_GO_BACK: ack_info_o.ack_type = ACK_GBN;
      default: ack_info_o.ack_type = ACK_ACK;
    endcase
  end

  // Hold buffer
  fdl_rx_hold_buffer #(
      .HOLD_FLITS(HOLD_FLITS)
  ) u_hold (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (link_down_i),
      .write_i             (store && !link_down_i),
      .write_index_i       (check_hdr_q.seq[HoldIndexW-1:0]),
      .write_flit_i        ({check_hdr_q.first_start, check_tlp_space_q}),
      .write_pending_i     (check_valid_q),
      .write_pending_bank_i(check_hdr_q.seq[0]),
      .release_limit_i     (expected_q),
      .release_seq_o       (release_seq),
      .flit_valid_o        (flit_valid_o),
      .flit_o              (flit_o),
      .flit_ready_i        (flit_ready_i)
  );

  // Received ack, nak and credit update
  logic rx_ack_valid_q, rx_cu_valid_q, rx_flit_good_q;
  ack_info_t rx_ack_q;
  credit_update_t rx_cu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_ack_valid_q <= 1'b0;
      rx_cu_valid_q  <= 1'b0;
      rx_flit_good_q <= 1'b0;
    end else begin
      rx_ack_valid_q <= check_good && !link_down_i;
      rx_cu_valid_q  <= check_good && check_hdr_q.cu_valid && !link_down_i;
      rx_flit_good_q <= check_good && !link_down_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_good) begin
      rx_ack_q.ack_type <= check_hdr_q.ack_type;
      rx_ack_q.ack_seq  <= check_hdr_q.ack_seq;
      rx_ack_q.nak_id   <= check_hdr_q.nak_id;
      rx_cu_q.cu_valid  <= check_hdr_q.cu_valid;
      rx_cu_q.cu_sel    <= check_hdr_q.cu_sel;
      rx_cu_q.cu_value  <= check_hdr_q.cu_value;
    end
  end

  assign rx_ack_valid_o = rx_ack_valid_q;
  assign rx_ack_o = rx_ack_q;
  assign rx_cu_valid_o = rx_cu_valid_q;
  assign rx_cu_o = rx_cu_q;
  assign rx_flit_good_o = rx_flit_good_q;

  // Statistics
  stat_vec_t stat_d, stat_q;

  always_comb begin
    stat_d = '0;
    stat_d[STAT_FLIT_RX] = check_valid_q;
    stat_d[STAT_FLIT_BAD] = check_valid_q && check_bad_q;
    stat_d[STAT_CRC_ERROR] = check_valid_q && check_crc_error_q;
    stat_d[STAT_FEC_CORRECTED] = in_corrected_q;
    stat_d[STAT_SNAK_TX] = new_snak;
    stat_d[STAT_GBN_TX] = new_gbn;
    stat_d[STAT_HOLD_FULL] = hold_full;
    stat_d[STAT_DUPLICATE] = duplicate;
    if (link_down_i) begin
      stat_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q <= stat_d;
    end
  end

  assign stat_o = stat_q;

  // Invariants
  logic [SEQ_W-1:0] release_backlog, last_held_span;
  assign release_backlog = expected_q - release_seq;
  assign last_held_span  = hold_next_q - SEQ_W'(1) - release_seq;

  `FDL_ASSERT(CrcAlignedWithStage, stage2_valid_q |-> crc_valid)
  `FDL_ASSERT(BacklogWithinHold, int'(release_backlog) <= int'(HOLD_FLITS))
  `FDL_ASSERT(
      HeldWithinHold,
      mode_q == RX_SELECTIVE && held > SEQ_W'(1) |-> int'(last_held_span) < int'(HOLD_FLITS))
  `FDL_ASSERT(HeldAheadOfExpected, mode_q == RX_SELECTIVE |-> held != '0 && held < HalfSeqSpace)
  `FDL_ASSERT(StoreNeedsRoom, store |-> room && check_good && check_payload)
  `FDL_ASSERT(OneNakAtATime, !(new_snak && new_gbn))
  `FDL_ASSERT(NakIdTogglesOncePerSentNak,
              (nak_id_d != nak_id_q) == ((new_snak || new_gbn) && (nak_sent_q || ack_taken_i)))
  `FDL_COVER(NakReplacedUnsent, (new_snak || new_gbn) && !nak_sent_q && !ack_taken_i)
  `FDL_ASSERT(FlitHeldWhileStalled,
              flit_valid_o && !flit_ready_i && !link_down_i |=> flit_valid_o && $stable(flit_o))
  `FDL_ASSERT_KNOWN(AckInfoKnown, ack_info_o)
  `FDL_ASSERT_KNOWN(CheckValidKnown, check_valid_q)
  `FDL_ASSERT(ModeLegal, mode_q inside {RX_ACKING, RX_SELECTIVE, RX_GO_BACK})
  `FDL_COVER(SelectiveNak, new_snak)
  `FDL_COVER(GoBackNak, new_gbn)
  `FDL_COVER(HoldFull, hold_full)
  `FDL_COVER(ReplacementArrives, check_good && mode_q == RX_SELECTIVE && mode_d == RX_ACKING)

endmodule
