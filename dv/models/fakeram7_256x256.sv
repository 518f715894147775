// Simulation model of the fakeram7_256x256 SRAM macro, with its pin names

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem[256];

  function automatic logic [255:0] garbage();
    logic [255:0] value;
    value = '0;
    for (int unsigned bit_index = 0; bit_index < 256; bit_index += 32) begin
      value = (value << 32) | 256'($urandom);
    end
    return value;
  endfunction

  // A write returns the old word, and an idle cycle leaves random data on the output, so a
  // wrapper that relies on the output after anything but a read is caught.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= garbage();
    end
  end

endmodule
