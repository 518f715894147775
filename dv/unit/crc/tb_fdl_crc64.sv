// Flit CRC against a bit-serial reference

module tb_fdl_crc64;
  import fdl_pkg::*;

  localparam int unsigned NumRandom = 2000;
  localparam int unsigned WatchdogCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid_in = 1'b0;
  logic [CRC_COVER_W-1:0] data_in = '0;
  logic valid_out;
  logic [CRC_W-1:0] crc_out;

  logic [CRC_W-1:0] expected_q[$];
  int unsigned checked = 0;
  int unsigned errors = 0;
  int unsigned cycles = 0;

  fdl_crc64 dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid_in),
      .data_i (data_in),
      .valid_o(valid_out),
      .crc_o  (crc_out)
  );

  always #1 clk = ~clk;

  `include "crc64_serial.svh"

  // Stimulus is queued and driven from one clocked process, with an empty
  // entry standing for an idle cycle
  typedef struct {
    logic valid;
    logic [CRC_COVER_W-1:0] data;
  } stimulus_t;
  stimulus_t stimulus_q[$];

  function automatic void send(input logic [CRC_COVER_W-1:0] data);
    stimulus_q.push_back('{valid: 1'b1, data: data});
  endfunction

  function automatic void idle(input int unsigned count);
    repeat (count) stimulus_q.push_back('{valid: 1'b0, data: '0});
  endfunction

  always @(posedge clk) begin
    if (rst_n && stimulus_q.size() != 0) begin
      stimulus_t item;
      item = stimulus_q.pop_front();
      valid_in <= item.valid;
      data_in  <= item.data;
      if (item.valid) expected_q.push_back(flit_crc(item.data));
    end else begin
      valid_in <= 1'b0;
    end
  end

  function automatic logic [CRC_COVER_W-1:0] random_data();
    logic [CRC_COVER_W-1:0] data;
    for (int w = 0; w < CRC_COVER_W / 16; w++) data[16*w+:16] = 16'($urandom);
    return data;
  endfunction

  // Result check
  always @(posedge clk) begin
    if (rst_n && valid_out) begin
      if (expected_q.size() == 0) begin
        $error("result without a request");
        errors++;
      end else begin
        logic [CRC_W-1:0] expected;
        expected = expected_q.pop_front();
        if (crc_out !== expected) begin
          $error("crc %h, expected %h", crc_out, expected);
          errors++;
        end
        checked++;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog expired after %0d cycles", cycles);
  end

  initial begin
    byte unsigned check_string[];
    logic [CRC_COVER_W-1:0] data;
    int unsigned seed;
    string test_name;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "crc64";
    void'($urandom(seed));

    // The reference itself against the published check value of this
    // polynomial with inverted start and result ("123456789")
    check_string = new[9];
    foreach (check_string[i]) check_string[i] = byte'(32'h31 + i);
    if (serial_crc(check_string, 9) !== 64'h62EC_59E3_F1A4_F00A) begin
      $error("reference check value %h", serial_crc(check_string, 9));
      errors++;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Corner data
    send('0);
    send('1);
    for (int position = 0; position < CRC_COVER_W; position += 37) begin
      data = '0;
      data[position] = 1'b1;
      send(data);
    end
    data = '0;
    data[CRC_COVER_W-1] = 1'b1;
    send(data);
    data = '1;
    data[0] = 1'b0;
    send(data);
    for (int b = 0; b < CRC_COVER_BYTES; b++) data[8*b+:8] = 8'(b);
    send(data);

    // Random data, back to back and with gaps
    for (int n = 0; n < NumRandom; n++) begin
      send(random_data());
      if ($urandom_range(3) == 0) idle($urandom_range(3));
    end

    wait (stimulus_q.size() == 0);
    repeat (4) @(posedge clk);
    if (expected_q.size() != 0) begin
      $error("%0d results missing", expected_q.size());
      errors++;
    end
    if (errors != 0 || checked < NumRandom) begin
      $fatal(1, "%0d errors, %0d results checked", errors, checked);
    end
    $display("TEST PASSED: %s (%0d results)", test_name, checked);
    $finish;
  end

endmodule
