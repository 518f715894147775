// APB manager for single accesses
module fdl_tb_apb_driver
  import fdl_pkg::*;
(
  input logic pclk_i,
  input logic preset_ni,
  fdl_tb_apb_if apb
);

  localparam int TIMEOUT = 400;

  // Callers in parallel processes take turns for whole accesses
  semaphore bus_lock = new(1);
  bit release_due = 1'b0;
  time released_at = '1;

  initial begin
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
  end

  // Set when the last access was cut short by preset_ni, as a manager on the
  // same APB reset would drop it
  bit aborted = 1'b0;

  // Returns 0 in completed when pready never came
  task automatic access (input bit write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                         output logic slverr, output bit completed);
    int waited;
    bus_lock.get(1);
    aborted = 1'b0;

    // The bus is released on the falling edge, so that an access called right after the
    // last one goes back to back and psel is written once a time step. Verilator drops the
    // later of two such writes in one step of a process that waits on events (seen with
    // accesses called in a loop), and psel would stay low.
    if (released_at == $time) @(posedge pclk_i);
    release_due = 1'b0;
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= write;
    apb.paddr <= addr;
    apb.pwdata <= wdata;
    apb.pstrb <= write ? 4'hF : 4'h0;
    apb.pprot <= 3'b000;
    @(posedge pclk_i);
    apb.penable <= 1'b1;
    completed = 0;
    rdata = '0;
    slverr = 1'b0;
    for (waited = 0; waited < TIMEOUT; waited++) begin
      @(posedge pclk_i or negedge preset_ni);
      if (!preset_ni) begin
        aborted = 1'b1;
        break;
      end
      if (apb.pready === 1'b1) begin
        completed = 1;
        rdata = apb.prdata;
        slverr = apb.pslverr;
        break;
      end
    end
    release_bus();
  endtask

  // Drives a write whose manager is not under preset_ni, for cycles APB cycles,
  // and counts the cycles in which pready was seen
  task automatic offer_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                             input int cycles, output int ready_seen);
    bus_lock.get(1);
    if (released_at == $time) @(posedge pclk_i);
    release_due = 1'b0;
    ready_seen = 0;
    apb.psel <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite <= 1'b1;
    apb.paddr <= addr;
    apb.pwdata <= wdata;
    apb.pstrb <= 4'hF;
    @(posedge pclk_i);
    apb.penable <= 1'b1;
    repeat (cycles) begin
      @(posedge pclk_i);
      if (apb.pready === 1'b1) ready_seen++;
    end
    release_bus();
  endtask

  // Drops psel on the next falling edge unless another access has begun by then
  task automatic release_bus();
    release_due = 1'b1;
    fork
      begin
        @(negedge pclk_i);
        if (release_due) begin
          apb.psel <= 1'b0;
          apb.penable <= 1'b0;
          release_due = 1'b0;
          released_at = $time;
        end
      end
    join_none
    bus_lock.put(1);
  endtask
endmodule
