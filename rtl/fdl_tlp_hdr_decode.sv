// TLP header decode and malformed check at one DW position

module fdl_tlp_hdr_decode
  import fdl_pkg::*;
  import fdl_unpacker_pkg::*;
(
    input  tlp_hdr_t            hdr_i,
    output logic                nop_o,
    output logic      [LEN_W:0] wire_len_o,
    output tlp_meta_t           meta_o
);

  localparam logic [LEN_W-1:0] MaxWriteDw = LEN_W'(MAX_PAYLOAD_DW);
  localparam logic [LEN_W-1:0] MaxReadDw = LEN_W'(MAX_READ_BYTES / 4);
  localparam logic [LEN_W-1:0] MaxMsgDw = LEN_W'(MSG_DATA_BYTES / 4);
  localparam logic [TAG_W-1:0] TagLimit = MSG_TAG_BASE + TAG_W'(NUM_MSG_TAGS);

  tlp_type_e  tlp_type;
  tlp_class_e tlp_cls;
  logic has_data, malformed;
  logic [LEN_W:0] write_end, read_end;
  logic [2:0] lines;
  logic [6:0] block_dw;

  assign tlp_type = hdr_i.tlp_type;
  assign tlp_cls = tlp_class(tlp_type);
  assign has_data = tlp_has_data(tlp_type);

  assign nop_o = (tlp_type == TLP_NOP);
  assign wire_len_o = (LEN_W + 1)'(TLP_HDR_DW) + (has_data ? (LEN_W + 1)'(hdr_i.len_dw) : '0);

  // DW offset inside a 512-byte block, the low bits of info_mem_t.addr_dw
  assign block_dw = hdr_i.info[8:2];

  // Boundary checks, DW offset inside the 512-byte and 256-byte block plus length
  assign write_end = (LEN_W + 1)'(block_dw[6:0]) + (LEN_W + 1)'(hdr_i.len_dw);
  assign read_end = (LEN_W + 1)'(block_dw[5:0]) + (LEN_W + 1)'(hdr_i.len_dw);

  always_comb begin
    malformed = 1'b0;
    if (tlp_cls == CLASS_NONE) begin
      malformed = 1'b1;
    end
    if (has_data && hdr_i.len_dw == '0) begin
      malformed = 1'b1;
    end
    unique case (tlp_type)
      TLP_MWR:   malformed |= (hdr_i.len_dw > MaxWriteDw) || (write_end > (LEN_W + 1)'(MaxWriteDw));
      TLP_MRD:   malformed |= (hdr_i.len_dw > MaxReadDw) || (read_end > (LEN_W + 1)'(MaxReadDw));
      TLP_CFGWR: malformed |= (hdr_i.len_dw != LEN_W'(1));
      TLP_CPL:   malformed |= (hdr_i.tag >= TagLimit);
      TLP_CPLD:  malformed |= (hdr_i.tag >= TagLimit) || (hdr_i.len_dw > MaxReadDw);
      TLP_MSGD:  malformed |= (hdr_i.len_dw > MaxMsgDw);
      default:   ;
    endcase
  end

  assign lines = tlp_num_lines(hdr_i);

  always_comb begin
    meta_o.has_data = has_data;
    meta_o.posted = (tlp_cls == CLASS_P);
    meta_o.vc = hdr_i.vc;
    meta_o.start_dw = tlp_start_dw(hdr_i);
    meta_o.beats = has_data ? lines : BEATS_W'(1);
    if (has_data && (hdr_i.len_dw < LEN_W'(LINE_DW) - LEN_W'(meta_o.start_dw))) begin
      meta_o.first_last = 6'(TLP_HDR_DW) + 6'(hdr_i.len_dw) - 6'd1;
    end else if (has_data) begin
      meta_o.first_last = 6'(TLP_HDR_DW) + 6'(LINE_DW) - 6'(meta_o.start_dw) - 6'd1;
    end else begin
      meta_o.first_last = 6'(TLP_HDR_DW - 1);
    end

    if (malformed || nop_o) begin
      meta_o.dest = DEST_DROP;
    end else if (tlp_cls == CLASS_CPL) begin
      if (hdr_i.tag < ATS_TAG_BASE) begin
        meta_o.dest = DEST_CPL;
      end else if (hdr_i.tag < MSG_TAG_BASE) begin
        meta_o.dest = DEST_ATS;
      end else begin
        meta_o.dest = DEST_MSG;
      end
    end else if (has_data) begin
      meta_o.dest = DEST_REQ_DATA;
    end else begin
      meta_o.dest = DEST_REQ;
    end
  end

endmodule
