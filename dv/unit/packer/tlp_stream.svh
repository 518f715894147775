// TLP stream generator and unpacking model shared by the transmit testbenches

localparam int unsigned MaxFlitStarts = 8;
localparam int unsigned MaxTlpFlits = 3;

typedef logic [31:0] dw_t;

typedef struct {
  tlp_hdr_t  hdr;
  dw_t       dws[$];
  xlat_tag_t xlat;
  int        tag_index;
} tlp_t;

// Expected TLPs per lane, in lane order
tlp_t expected_p[$];
tlp_t expected_np[$];
tx_chunk_t chunk_q[$];
tx_np_tlp_t np_q[$];

int unsigned errors = 0;
int unsigned cycles = 0;
int unsigned flits = 0;
int unsigned partial_flits = 0;
int unsigned pad_flits = 0;
int unsigned three_flit_tlps = 0;
int unsigned got_p = 0;
int unsigned got_np = 0;
int unsigned max_starts_seen = 0;
int unsigned waited_tlps = 0;
logic dma512 = 1'b0;

// Start of the filler that closed the last complete flit without eight starts,
// or -1. The next flit must open with a TLP that would not have fit there.
int filler_before = -1;

// Translation tags: generated on about half the TLPs and carried on every
// chunk, expected back from the packer once, when the lane's last chunk of the
// TLP has been accepted. Index 0 is
// the non-posted lane and 1 the posted lane.
int unsigned tags_made[2] = '{0, 0};
int unsigned tags_released[2] = '{0, 0};
xlat_tag_t release_due[2][$];
int unsigned tlps_placed = 0;
bit all_tagged = 1'b0;

function automatic xlat_tag_t random_tag(output int tag_index, input int lane);
  xlat_tag_t tag;
  tag = '0;
  tag_index = -1;
  if (all_tagged || $urandom_range(1) == 0) begin
    tag.valid = 1'b1;
    tag.epoch = EPOCH_W'($urandom());
    tag_index = int'(tags_made[lane]);
    tags_made[lane]++;
  end
  return tag;
endfunction

// Lane drivers report what the packer accepted
task automatic note_chunk_accepted(input tx_chunk_t chunk);
  if (chunk.eop && chunk.xlat.valid) release_due[1].push_back(chunk.xlat);
  if (chunk.sop) tlps_placed++;
endtask

task automatic note_np_accepted(input tx_np_tlp_t tlp);
  if (tlp.xlat.valid) release_due[0].push_back(tlp.xlat);
  tlps_placed++;
endtask

// Releases come in lane order, one a TLP, the cycle after the last chunk is
// accepted. Entry 0 is the non-posted lane, 1 and 2 the posted lane's chunks.
task automatic check_releases(input xlat_tag_t released[3]);
  for (int k = 0; k < 3; k++) begin
    int lane;
    lane = (k == 0) ? 0 : 1;
    if (!released[k].valid) continue;
    if (release_due[lane].size() == 0) begin
      $error("translation tag released on lane entry %0d with no tagged TLP placed", k);
      errors++;
    end else begin
      xlat_tag_t expected;
      expected = release_due[lane].pop_front();
      if (released[k] != expected) begin
        $error("lane entry %0d released epoch %0d, expected %0d", k, released[k].epoch,
               expected.epoch);
        errors++;
      end
      tags_released[lane]++;
    end
  end
endtask

// Every accepted tag is out and nothing is pending
task automatic check_all_released();
  for (int lane = 0; lane < 2; lane++) begin
    if (release_due[lane].size() != 0) begin
      $error("%0d translation tags of lane %0d never released", release_due[lane].size(), lane);
      errors++;
    end
  end
  if (tags_released[0] == 0 || tags_released[1] == 0) begin
    $error("no translation tag released on a lane (%0d NP, %0d posted)", tags_released[0],
           tags_released[1]);
    errors++;
  end
endtask

// Stimulus

function automatic dw_t random_dw();
  return $urandom();
endfunction

function automatic logic [LINE_W-1:0] random_line();
  logic [LINE_W-1:0] line;
  for (int d = 0; d < LINE_DW; d++) line[32*d+:32] = random_dw();
  return line;
endfunction

function automatic tlp_hdr_t random_header(tlp_type_e kind, int unsigned len_dw);
  tlp_hdr_t  hdr;
  info_mem_t mem;
  info_cpl_t cpl;
  hdr = {$urandom(), $urandom(), $urandom(), $urandom()};
  hdr.tlp_type = kind;
  hdr.len_dw = LEN_W'(len_dw);
  unique case (kind)
    TLP_MWR: begin
      // Stay inside one 512-byte block
      mem = info_mem_t'(hdr.info);
      mem.addr_dw[6:0] = 7'($urandom_range(128 - len_dw));
      hdr.info = mem;
    end
    TLP_CPLD: begin
      cpl = info_cpl_t'(hdr.info);
      cpl.lower_addr = 7'($urandom_range((len_dw > 32) ? 64 - len_dw : 31) * 4);
      hdr.info = cpl;
    end
    default: ;
  endcase
  return hdr;
endfunction

task automatic make_posted();
  tlp_t tlp;
  tlp_type_e kind;
  int unsigned len_dw;
  int unsigned pick;
  int unsigned dw_pos;
  int unsigned remaining;
  logic [LINE_W-1:0] line;
  tx_chunk_t chunk;

  pick = dma512 ? 0 : $urandom_range(99);
  if (dma512) begin
    kind   = TLP_MWR;
    len_dw = MAX_PAYLOAD_DW;
  end else if (pick < 60) begin
    kind   = TLP_MWR;
    len_dw = ($urandom_range(9) == 0) ? 128 : $urandom_range(128);
  end else if (pick < 75) begin
    kind   = TLP_CPLD;
    len_dw = $urandom_range(1, 64);
  end else if (pick < 85) begin
    kind   = TLP_MSGD;
    len_dw = $urandom_range(1, 16);
  end else if (pick < 93) begin
    kind   = TLP_CPL;
    len_dw = 0;
  end else begin
    kind   = TLP_MSG;
    len_dw = 0;
  end

  tlp.hdr  = random_header(kind, len_dw);
  tlp.xlat = random_tag(tlp.tag_index, 1);
  for (int d = 0; d < TLP_HDR_DW; d++) tlp.dws.push_back(tlp.hdr[32*d+:32]);

  chunk = '0;
  chunk.data[TLP_HDR_W-1:0] = tlp.hdr;
  chunk.data[LINE_W-1:TLP_HDR_W] = (LINE_W - TLP_HDR_W)'(random_line());
  chunk.start_dw = '0;
  chunk.dw_count = (DW_IDX_W + 1)'(TLP_HDR_DW);
  chunk.sop = 1'b1;
  chunk.eop = (tlp_wire_dw(tlp.hdr) == 8'(TLP_HDR_DW));
  chunk.xlat = tlp.xlat;
  chunk_q.push_back(chunk);

  dw_pos = int'(tlp_start_dw(tlp.hdr));
  remaining = int'(tlp_wire_dw(tlp.hdr)) - TLP_HDR_DW;
  while (remaining > 0) begin
    int unsigned count;
    count = LINE_DW - dw_pos;
    if (count > remaining) count = remaining;
    line = random_line();
    chunk = '0;
    chunk.data = line;
    chunk.start_dw = DW_IDX_W'(dw_pos);
    chunk.dw_count = (DW_IDX_W + 1)'(count);
    chunk.sop = 1'b0;
    chunk.eop = (count == remaining);
    chunk.xlat = tlp.xlat;
    chunk_q.push_back(chunk);
    for (int d = 0; d < count; d++) tlp.dws.push_back(line[32*(dw_pos+d)+:32]);
    remaining -= count;
    dw_pos = 0;
  end
  expected_p.push_back(tlp);
endtask

task automatic make_non_posted();
  tlp_t tlp;
  tx_np_tlp_t np;
  tlp_type_e kind;
  int unsigned pick;
  pick = $urandom_range(99);
  if (pick < 70) kind = TLP_MRD;
  else if (pick < 80) kind = TLP_CFGRD;
  else if (pick < 92) kind = TLP_CFGWR;
  else kind = TLP_TRANS_REQ;
  np.hdr  = random_header(kind, (kind == TLP_CFGWR) ? 1 : $urandom_range(1, 64));
  np.data = random_dw();
  np.xlat = random_tag(tlp.tag_index, 0);
  tlp.xlat = np.xlat;
  for (int d = 0; d < TLP_HDR_DW; d++) tlp.dws.push_back(np.hdr[32*d+:32]);
  if (tlp_has_data(kind)) tlp.dws.push_back(np.data);
  tlp.hdr = np.hdr;
  np_q.push_back(np);
  expected_np.push_back(tlp);
endtask

// Unpacking model
tlp_t current;
int unsigned current_need = 0;
int unsigned current_flits = 0;

task automatic finish_tlp();
  tlp_t expected;
  tlp_class_e kind;
  kind = tlp_class(current.hdr.tlp_type);
  if (kind == CLASS_NP) begin
    if (expected_np.size() == 0) begin
      $error("unexpected NP TLP %h", current.hdr);
      errors++;
      return;
    end
    expected = expected_np.pop_front();
    got_np++;
  end else begin
    if (expected_p.size() == 0) begin
      $error("unexpected posted TLP %h", current.hdr);
      errors++;
      return;
    end
    expected = expected_p.pop_front();
    got_p++;
  end
  if (expected.dws.size() != current.dws.size()) begin
    $error("TLP length %0d DWs, expected %0d (%h)", current.dws.size(), expected.dws.size(),
           expected.hdr);
    errors++;
  end else begin
    foreach (expected.dws[i]) begin
      if (expected.dws[i] !== current.dws[i]) begin
        $error("TLP %h DW %0d is %h, expected %h", expected.hdr, i, current.dws[i],
               expected.dws[i]);
        errors++;
        break;
      end
    end
  end
  if (current_flits >= 3) three_flit_tlps++;
  if (current_flits > MaxTlpFlits) begin
    $error("TLP %h ends in the %0dth flit counted from its start", expected.hdr, current_flits);
    errors++;
  end
  if (expected.xlat.valid) begin
    int lane;
    lane = (kind == CLASS_NP) ? 0 : 1;
    if (expected.tag_index >= int'(tags_released[lane])) begin
      $error("TLP %h left in a flit before its translation tag was released", expected.hdr);
      errors++;
    end
  end
endtask

// A partial flit was closed by the framer's take; lanes_busy says a TLP was
// offered at that take. check_closing is off where the caller cannot tell.
task automatic unpack_flit(input flit_body_t body, input logic partial, input logic lanes_busy,
                           input logic check_closing);
  int unsigned position;
  int unsigned starts;
  int unsigned filler_from;
  logic filler;
  dw_t dw;
  flits++;
  if (partial) partial_flits++;
  if (current_need != 0) current_flits++;

  // A TLP moved to this flit must not have fit in three flits from the filler
  if (filler_before >= 0) begin
    tlp_hdr_t moved;
    moved = tlp_hdr_t'({96'b0, body.tlp_space[31:0]});
    if (body.first_start != 6'd0 || moved.tlp_type == TLP_NOP) begin
      $error("filler from DW %0d of the previous flit, but no TLP opens this one", filler_before);
      errors++;
    end else if (filler_before + int'(tlp_wire_dw(moved)) <= MaxTlpFlits * TLP_SPACE_DW) begin
      $error("filler from DW %0d of the previous flit, but the %0d-DW TLP after it fits there",
             filler_before, tlp_wire_dw(moved));
      errors++;
    end else begin
      waited_tlps++;
    end
    filler_before = -1;
  end

  // Continuation of the previous TLP
  position = 0;
  while (current_need != 0 && position < TLP_SPACE_DW) begin
    current.dws.push_back(body.tlp_space[32*position+:32]);
    position++;
    current_need--;
  end
  if (current_need == 0 && current.dws.size() != 0) begin
    finish_tlp();
    current.dws.delete();
  end
  if (position == TLP_SPACE_DW) begin
    if (body.first_start != FIRST_START_NONE) begin
      $error("first_start %0d in a flit the previous TLP fills", body.first_start);
      errors++;
    end
    return;
  end
  if (body.first_start == FIRST_START_NONE) begin
    if (check_closing && !partial) filler_before = int'(position);
    for (int d = position; d < TLP_SPACE_DW; d++) begin
      if (body.tlp_space[32*d+:32] != '0) begin
        $error("nonzero DW %0d after the last TLP", d);
        errors++;
      end
    end
    if (partial && lanes_busy) begin
      $error("flit closed with filler while a TLP was offered");
      errors++;
    end
    return;
  end
  if (body.first_start != 6'(position)) begin
    $error("first_start %0d, previous TLP ends at DW %0d", body.first_start, position);
    errors++;
    return;
  end

  // TLPs starting here
  starts = 0;
  filler = 1'b0;
  filler_from = 0;
  while (position < TLP_SPACE_DW) begin
    dw = body.tlp_space[32*position+:32];
    if (filler) begin
      if (dw != '0) begin
        $error("nonzero filler DW %0d", position);
        errors++;
      end
      position++;
    end else if (tlp_type_e'(dw[7:0]) == TLP_NOP) begin
      filler = 1'b1;
      filler_from = position;
    end else begin
      tlp_hdr_t first;
      first = tlp_hdr_t'({96'b0, dw});
      starts++;
      current.hdr = first;
      current.dws.delete();
      current_need  = int'(tlp_wire_dw(first));
      current_flits = 1;
      while (current_need != 0 && position < TLP_SPACE_DW) begin
        current.dws.push_back(body.tlp_space[32*position+:32]);
        position++;
        current_need--;
      end
      if (current.dws.size() >= TLP_HDR_DW) current.hdr = tlp_hdr_t'(pack_header(current.dws));
      if (current_need == 0) begin
        finish_tlp();
        current.dws.delete();
      end
    end
  end
  if (starts > MaxFlitStarts) begin
    $error("%0d TLP starts in one flit", starts);
    errors++;
  end
  if (starts > max_starts_seen) max_starts_seen = starts;

  // Filler in a flit taken complete follows an eighth start or comes before a
  // TLP that would not fit
  if (check_closing && filler && !partial) begin
    if (starts == MaxFlitStarts) pad_flits++;
    else filler_before = int'(filler_from);
  end
  if (partial && lanes_busy) begin
    $error("flit closed with filler while a TLP was offered");
    errors++;
  end
endtask

function automatic logic [TLP_HDR_W-1:0] pack_header(input dw_t dws[$]);
  logic [TLP_HDR_W-1:0] hdr;
  for (int d = 0; d < TLP_HDR_DW; d++) hdr[32*d+:32] = dws[d];
  return hdr;
endfunction

