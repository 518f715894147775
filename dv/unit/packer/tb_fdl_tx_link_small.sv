// Transmit link test at the replay depth of the proofs, so the window fills

module tb_fdl_tx_link_small;

  tb_fdl_tx_link #(
      .ReplayDepth(16),
      .TestName("tx_link_small")
  ) u_test ();

endmodule
