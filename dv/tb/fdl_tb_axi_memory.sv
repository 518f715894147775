// Memory behind an m_axi port, with backpressure, delays and error regions
module fdl_tb_axi_memory
  import fdl_pkg::*;
  import fdl_tb_pkg::*;
#(
  parameter int SIDE = 0
) (
  input logic clk_i,
  input logic rst_ni,
  fdl_tb_axi_if bus
);

  typedef struct {
    longint unsigned addr;
    int len;
    logic [AXI_ID_W-1:0] id;
    int beat;
    logic [1:0] resp;
    longint ready_at;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } beat_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0] resp;
  } region_t;

  byte unsigned mem[longint unsigned];
  burst_t write_bursts[$];
  beat_t write_beats[$];
  burst_t b_pending[$];
  burst_t r_pending[$];
  burst_t b_current;
  burst_t r_current;
  bit b_busy = 0;
  bit r_busy = 0;
  region_t error_regions[$];
  region_t held_reads[$];

  // Ready probability in percent, response delays in cycles
  int aw_ready = 90;
  int w_ready = 90;
  int ar_ready = 90;
  int r_gap = 10;
  int b_delay_max = 8;
  int r_delay_max = 16;
  bit stall_writes = 0;
  bit stall_reads = 0;
  bit stall_w = 0;

  int unsigned writes_done = 0;
  int unsigned reads_done = 0;

  // The read data block has its own generator, because simulators run the blocks in
  // either order
  fdl_tb_rng rng;
  fdl_tb_rng r_rng;

  function automatic void seed(longint unsigned value);
    rng = new(value * 16 + 64'(SIDE) + 2000);
    r_rng = new(value * 16 + 64'(SIDE) + 2008);
  endfunction

  function automatic void flush();
    write_bursts.delete();
    write_beats.delete();
    b_pending.delete();
    r_pending.delete();
    b_busy = 0;
    r_busy = 0;
  endfunction

  function automatic logic [1:0] region_resp(longint unsigned addr);
    foreach (error_regions[i]) begin
      if (addr >= error_regions[i].lo && addr < error_regions[i].hi) return error_regions[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  // Read data of a held region waits until the region is released
  function automatic bit held(longint unsigned addr);
    foreach (held_reads[i]) if (addr >= held_reads[i].lo && addr < held_reads[i].hi) return 1;
    return 0;
  endfunction

  function automatic void release_reads(longint unsigned addr);
    foreach (held_reads[i]) begin
      if (addr >= held_reads[i].lo && addr < held_reads[i].hi) begin
        held_reads.delete(i);
        return;
      end
    end
  endfunction

  function automatic byte unsigned peek(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : init_byte(addr);
  endfunction

  // Responses of one ID leave in order, other IDs may pass
  function automatic int pick(ref burst_t list[$], input bit reads = 0);
    foreach (list[i]) begin
      bit blocked;
      if (list[i].ready_at > longint'(cycle)) continue;
      if (reads && held(list[i].addr)) continue;
      blocked = 0;
      for (int j = 0; j < i; j++) if (list[j].id == list[i].id) blocked = 1;
      if (!blocked) return i;
    end
    return -1;
  endfunction

  function automatic void take_beats();
    burst_t burst;
    beat_t beat;
    longint unsigned base;
    while (write_bursts.size() > 0 && write_beats.size() > 0) begin
      burst = write_bursts[0];
      beat  = write_beats.pop_front();
      base  = (burst.addr & ~64'd127) + longint'(burst.beat) * 128;
      if (burst.resp == AXI_RESP_OKAY) begin
        for (int b = 0; b < AXI_STRB_W; b++)
        if (beat.strb[b]) mem[base+longint'(b)] = beat.data[8*b+:8];
      end
      ref_model.on_far_w(SIDE, base, beat.data, beat.strb);
      tb_check(beat.last == (burst.beat == burst.len), $sformatf(
               "%s m_axi WLAST on beat %0d of %0d", side_name(SIDE), burst.beat, burst.len + 1));
      burst.beat++;
      write_bursts[0] = burst;
      if (beat.last || burst.beat > burst.len) begin
        burst.ready_at = longint'(cycle) + longint'(rng.range(1, b_delay_max));
        b_pending.push_back(burst);
        void'(write_bursts.pop_front());
      end
    end
  endfunction

  // Request channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus.awready <= 1'b0;
      bus.wready  <= 1'b0;
      bus.arready <= 1'b0;
    end else begin
      if (bus.awvalid && bus.awready) begin
        burst_t burst;
        burst.addr = bus.awaddr;
        burst.len = int'(bus.awlen);
        burst.id = bus.awid;
        burst.beat = 0;
        burst.resp = region_resp(bus.awaddr);
        burst.ready_at = 0;
        ref_model.on_far_aw(SIDE, bus.awaddr, int'(bus.awlen), bus.awuser, bus.awburst, bus.awsize);
        write_bursts.push_back(burst);
      end
      if (bus.wvalid && bus.wready) begin
        beat_t beat;
        beat.data = bus.wdata;
        beat.strb = bus.wstrb;
        beat.last = bus.wlast;
        write_beats.push_back(beat);
      end
      take_beats();
      if (bus.arvalid && bus.arready) begin
        burst_t burst;
        burst.addr = bus.araddr;
        burst.len = int'(bus.arlen);
        burst.id = bus.arid;
        burst.beat = 0;
        burst.resp = region_resp(bus.araddr);
        burst.ready_at = longint'(cycle) + longint'(rng.range(1, r_delay_max));
        ref_model.on_far_ar(SIDE, bus.araddr, int'(bus.arlen), bus.aruser, bus.arburst, bus.arsize);
        r_pending.push_back(burst);
      end
      bus.awready <= !stall_writes && rng.chance(aw_ready);
      bus.wready  <= !stall_writes && !stall_w && rng.chance(w_ready);
      bus.arready <= !stall_reads && rng.chance(ar_ready);
    end
  end

  // Write responses
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus.bvalid <= 1'b0;
    end else begin
      if (bus.bvalid && bus.bready) begin
        ref_model.on_far_b(SIDE, b_current.addr);
        writes_done++;
        b_busy = 0;
      end
      if (!b_busy) begin
        int index;
        index = pick(b_pending);
        bus.bvalid <= 1'b0;
        if (index >= 0) begin
          b_current = b_pending[index];
          b_pending.delete(index);
          b_busy = 1;
          bus.bid <= b_current.id;
          bus.bresp <= b_current.resp;
          bus.bvalid <= 1'b1;
        end
      end
    end
  end

  // Read data, one burst at a time
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus.rvalid <= 1'b0;
    end else begin
      if (bus.rvalid && bus.rready) begin
        r_current.beat++;
        bus.rvalid <= 1'b0;
        if (r_current.beat > r_current.len) begin
          r_busy = 0;
          reads_done++;
        end
      end
      if (!r_busy) begin
        int index;
        index = pick(r_pending, 1);
        if (index >= 0) begin
          r_current = r_pending[index];
          r_pending.delete(index);
          r_busy = 1;
        end
      end
      if (r_busy && (!bus.rvalid || bus.rready) && !r_rng.chance(r_gap)) begin
        logic [AXI_DATA_W-1:0] data;
        longint unsigned base;
        base = (r_current.addr & ~64'd127) + longint'(r_current.beat) * 128;
        for (int b = 0; b < AXI_STRB_W; b++) data[8*b+:8] = peek(base + longint'(b));
        bus.rid <= r_current.id;
        bus.rdata <= data;
        bus.rresp <= r_current.resp;
        bus.rlast <= (r_current.beat == r_current.len);
        bus.rvalid <= 1'b1;
      end
    end
  end
endmodule
