// The unpacker testbench with request lane 1 limited to requests without payload
module tb_fdl_tlp_unpacker_lane1_headers;

  tb_fdl_tlp_unpacker #(
      .REQ1_DATA(1'b0)
  ) tb ();

endmodule
