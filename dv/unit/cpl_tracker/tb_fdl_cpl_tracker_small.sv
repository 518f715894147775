// Completion tracker at eight tags, so tags and generations wrap quickly

module tb_fdl_cpl_tracker_small;
  tb_fdl_cpl_tracker #(
      .NUM_TAGS (8),
      .TEST_NAME("cpl_tracker_small")
  ) tb ();
endmodule
