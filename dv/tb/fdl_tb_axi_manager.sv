// AXI manager on an s_axi port: drives queued requests and checks responses
module fdl_tb_axi_manager
  import fdl_pkg::*;
  import fdl_tb_pkg::*;
#(
  parameter int SIDE = 0
) (
  input logic clk_i,
  input logic rst_ni,
  fdl_tb_axi_if bus
);

  localparam int NUM_BUDGETS = 4;

  fdl_tb_txn aw_queue[$];
  fdl_tb_txn w_queue[$];
  fdl_tb_txn ar_queue[$];
  fdl_tb_txn b_wait[int][$];
  fdl_tb_txn r_wait[int][$];
  fdl_tb_txn aw_current;
  fdl_tb_txn ar_current;
  fdl_tb_txn w_current;
  int w_beat = 0;
  // Requests handed over, answered and dropped by a flush. Answers count by a
  // nonblocking update, so a generator that reads the count at a clock edge sees the
  // value from before that edge in every simulator.
  int issued[NUM_BUDGETS] = '{default: 0};
  int answered[NUM_BUDGETS] = '{default: 0};
  int dropped[NUM_BUDGETS] = '{default: 0};

  // W channel use while measuring
  bit measuring = 0;
  int unsigned w_offered = 0;
  int unsigned w_taken = 0;
  int unsigned aw_offered = 0;
  int unsigned aw_taken = 0;
  int unsigned measured_cycles = 0;

  // Random idle cycles, in percent
  int aw_gap = 10;
  int w_gap = 10;
  int ar_gap = 10;
  int b_stall = 10;
  int r_stall = 10;

  // One generator per clocked block, because simulators run the two blocks in either order
  fdl_tb_rng rng;
  fdl_tb_rng resp_rng;

  function automatic void seed(longint unsigned value);
    rng = new(value * 16 + 64'(SIDE) + 1000);
    resp_rng = new(value * 16 + 64'(SIDE) + 1008);
  endfunction

  function automatic int inflight_in(int budget);
    return issued[budget] - answered[budget] - dropped[budget];
  endfunction

  function automatic int inflight();
    int total;
    total = 0;
    for (int b = 0; b < NUM_BUDGETS; b++) total += inflight_in(b);
    return total;
  endfunction

  function automatic void push(fdl_tb_txn txn);
    issued[txn.budget]++;
    txn.queued_at = $time;
    if (txn.is_write) begin
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
    end else begin
      ar_queue.push_back(txn);
    end
  endfunction

  // Drops everything in flight when the port's block is reset
  function automatic void flush();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    b_wait.delete();
    r_wait.delete();
    aw_current = null;
    ar_current = null;
    w_current = null;
    w_beat = 0;
    for (int b = 0; b < NUM_BUDGETS; b++) dropped[b] = issued[b] - answered[b];
  endfunction

  function automatic bit write_idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && aw_current == null &&
        w_current == null && !bus.awvalid && !bus.wvalid;
  endfunction

  function automatic bit read_idle();
    return ar_queue.size() == 0 && ar_current == null && !bus.arvalid;
  endfunction

  function automatic bit idle();
    return write_idle() && read_idle();
  endfunction

  // Drives a request at the next clock edge, with no random gap and even while
  // the port is held in reset, so that the edge after that samples it. The
  // channels it uses must be idle.
  bit offer_due = 0;

  // A request is driven from the edge after the one it was queued at, whatever the
  // order in which the generator and this agent woke at that edge
  function automatic bit ready_to_drive(fdl_tb_txn queue[$]);
    return queue.size() > 0 && (offer_due || queue[0].queued_at < $time);
  endfunction

  function automatic void offer_next(fdl_tb_txn txn);
    if (txn.is_write ? !write_idle() : !read_idle())
      tb_error($sformatf("%s s_axi offer on a busy channel", side_name(SIDE)));
    push(txn);
    offer_due = 1;
  endfunction

  function automatic logic [AXI_USER_W-1:0] user_bits(fdl_tb_txn txn);
    return {txn.is_write ? txn.relaxed : 1'b0, 3'(txn.tc), 6'(txn.func)};
  endfunction

  function automatic void w_beat_data(fdl_tb_txn txn, int beat, output logic [AXI_DATA_W-1:0] data,
                                      output logic [AXI_STRB_W-1:0] strb);
    longint unsigned base;
    longint unsigned byte_addr;
    base = txn.line_base() + longint'(beat) * 128;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      byte_addr = base + longint'(b);
      if (byte_addr >= txn.addr && byte_addr < txn.end_addr()) begin
        data[8*b+:8] = txn.wdata[byte_addr-txn.addr];
        strb[b] = 1'b1;
      end else begin
        data[8*b+:8] = 8'(rng.next32());
        strb[b] = 1'b0;
      end
    end
    if (txn.strb_override.size() > beat) strb = txn.strb_override[beat];
  endfunction

  task automatic drive_aw();
    if (aw_current == null && ready_to_drive(aw_queue) && (offer_due || !rng.chance(aw_gap))) begin
      aw_current = aw_queue.pop_front();
      bus.awid <= aw_current.axi_id;
      bus.awaddr <= aw_current.axi_addr;
      bus.awlen <= 8'(aw_current.beats - 1);
      bus.awsize <= aw_current.size;
      bus.awburst <= aw_current.burst;
      bus.awlock <= 1'b0;
      bus.awcache <= 4'(rng.next32());
      bus.awprot <= 3'(rng.next32());
      bus.awqos <= 4'(rng.next32());
      bus.awuser <= user_bits(aw_current);
      bus.awvalid <= 1'b1;
    end
  endtask

  task automatic drive_ar();
    if (ar_current == null && ready_to_drive(ar_queue) && (offer_due || !rng.chance(ar_gap))) begin
      ar_current = ar_queue.pop_front();
      bus.arid <= ar_current.axi_id;
      bus.araddr <= ar_current.axi_addr;
      bus.arlen <= 8'(ar_current.beats - 1);
      bus.arsize <= ar_current.size;
      bus.arburst <= ar_current.burst;
      bus.arlock <= 1'b0;
      bus.arcache <= 4'(rng.next32());
      bus.arprot <= 3'(rng.next32());
      bus.arqos <= 4'(rng.next32());
      bus.aruser <= user_bits(ar_current);
      bus.arvalid <= 1'b1;
    end
  endtask

  task automatic drive_w();
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    if (w_current == null && ready_to_drive(w_queue)) begin
      w_current = w_queue.pop_front();
      w_beat = 0;
    end
    if (w_current != null && (offer_due || !rng.chance(w_gap))) begin
      w_beat_data(w_current, w_beat, data, strb);
      bus.wdata  <= data;
      bus.wstrb  <= strb;
      bus.wlast  <= (w_beat == w_current.beats - 1);
      bus.wvalid <= 1'b1;
    end
  endtask

  // Address and data channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus.awvalid <= 1'b0;
      bus.wvalid  <= 1'b0;
      bus.arvalid <= 1'b0;
      if (offer_due) begin
        drive_aw();
        drive_w();
        drive_ar();
        offer_due = 0;
      end
    end else begin
      if (bus.awvalid && bus.awready) begin
        ref_model.on_aw(aw_current);
        b_wait[int'(aw_current.axi_id)].push_back(aw_current);
        aw_current = null;
        bus.awvalid <= 1'b0;
      end
      if (!bus.awvalid || bus.awready) drive_aw();

      if (measuring) measured_cycles++;
      if (measuring && bus.awvalid) aw_offered++;
      if (measuring && bus.awvalid && bus.awready) aw_taken++;
      if (measuring && bus.wvalid) w_offered++;
      if (measuring && bus.wvalid && bus.wready) w_taken++;
      if (bus.wvalid && bus.wready) begin
        bus.wvalid <= 1'b0;
        w_beat++;
        if (w_beat == w_current.beats) w_current = null;
      end
      if (!bus.wvalid || bus.wready) drive_w();

      if (bus.arvalid && bus.arready) begin
        ref_model.on_ar(ar_current);
        r_wait[int'(ar_current.axi_id)].push_back(ar_current);
        ar_current = null;
        bus.arvalid <= 1'b0;
      end
      if (!bus.arvalid || bus.arready) drive_ar();
      offer_due = 0;
    end
  end

  // Response channels
  always @(posedge clk_i or negedge rst_ni) begin
    int done[NUM_BUDGETS];
    if (!rst_ni) begin
      bus.bready <= 1'b0;
      bus.rready <= 1'b0;
    end else begin
      done = answered;
      if (bus.bvalid && bus.bready) begin
        if (!b_wait.exists(int'(bus.bid)) || b_wait[int'(bus.bid)].size() == 0) begin
          tb_error($sformatf("%s s_axi B with ID %0h and no write waiting", side_name(SIDE), bus.bid
                   ));
        end else begin
          done[b_wait[int'(bus.bid)][0].budget]++;
          ref_model.on_b(b_wait[int'(bus.bid)].pop_front(), bus.bresp);
        end
      end
      if (bus.rvalid && bus.rready) begin
        if (!r_wait.exists(int'(bus.rid)) || r_wait[int'(bus.rid)].size() == 0) begin
          tb_error($sformatf("%s s_axi R with ID %0h and no read waiting", side_name(SIDE), bus.rid
                   ));
        end else begin
          fdl_tb_txn read;
          read = r_wait[int'(bus.rid)][0];
          ref_model.on_r(read, bus.rdata, bus.rresp, bus.rlast);
          if (read.beats_seen >= read.beats) begin
            done[read.budget]++;
            void'(r_wait[int'(bus.rid)].pop_front());
          end
        end
      end
      answered <= done;
      bus.bready <= !resp_rng.chance(b_stall);
      bus.rready <= !resp_rng.chance(r_stall);
    end
  end
endmodule
