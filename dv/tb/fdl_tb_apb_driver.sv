// APB manager for single accesses
module fdl_tb_apb_driver
  import fdl_pkg::*;
(
  input logic pclk_i,
  input logic preset_ni,
  fdl_tb_apb_if apb
);

  localparam int TIMEOUT = 400;

  initial begin
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
  end

  // Returns 0 in completed when pready never came
  task automatic access (input bit write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                         output logic slverr, output bit completed);
    int waited;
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
      @(posedge pclk_i);
      if (apb.pready === 1'b1) begin
        completed = 1;
        rdata = apb.prdata;
        slverr = apb.pslverr;
        break;
      end
    end
    apb.psel <= 1'b0;
    apb.penable <= 1'b0;
  endtask
endmodule
