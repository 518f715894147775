// Credit manager: transmit and receive halves sharing the credit update field

`include "fdl_assert.svh"

module fdl_credit_manager
  import fdl_pkg::*;
  import fdl_credit_pkg::*;
#(
    parameter credit_partition_t DEFAULT_PARTITION = CREDIT_PARTITION_DEFAULT,
    parameter int unsigned NUM_CREDIT_PORTS = 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  link_state_e       link_state_i,
    input  logic              flit_boundary_i,
    input  logic              rx_cu_valid_i,
    input  credit_update_t    rx_cu_i,
    output credit_update_t    cu_o,
    input  logic              cu_taken_i,
    input  credit_free_t      credit_take_i     [NUM_CREDIT_PORTS],
    input  credit_free_t      credit_free_i     [NUM_CREDIT_PORTS],
    input  credit_partition_t partition_i,
    input  logic              partition_commit_i,
    output logic              credits_ready_o,
    output tx_credit_ok_t     tx_ok_o,
    input  tx_debit_t         debit_i,
    output tx_debit_pool_t    debit_pool_o
);

  logic session, rx_session, up;
  logic conf_valid;
  credit_update_t conf, rx_side_cu;
  logic [8:0] cap_hdr, cap_data;

  assign session = (link_state_i == LINK_INIT) || (link_state_i == LINK_UP);
  assign up = (link_state_i == LINK_UP);

  // The receive path flushes only at link down and takes TLPs through a retrain,
  // so the receive session lasts until then
  assign rx_session = (link_state_i != LINK_DOWN);

  fdl_credit_tx u_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .session_i      (session),
      .up_i           (up),
      .flit_boundary_i(flit_boundary_i),
      .rx_cu_valid_i  (rx_cu_valid_i),
      .rx_cu_i        (rx_cu_i),
      .cap_hdr_i      (cap_hdr),
      .cap_data_i     (cap_data),
      .tx_ok_o        (tx_ok_o),
      .debit_i        (debit_i),
      .debit_pool_o   (debit_pool_o),
      .conf_valid_o   (conf_valid),
      .conf_o         (conf),
      .conf_taken_i   (cu_taken_i && conf_valid),
      .credits_ready_o(credits_ready_o)
  );

  fdl_credit_rx #(
      .DEFAULT_PARTITION(DEFAULT_PARTITION),
      .NUM_CREDIT_PORTS (NUM_CREDIT_PORTS)
  ) u_rx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .session_i         (rx_session),
      .up_i              (up),
      .flit_boundary_i   (flit_boundary_i),
      .credit_take_i     (credit_take_i),
      .credit_free_i     (credit_free_i),
      .partition_i       (partition_i),
      .partition_commit_i(partition_commit_i),
      .rx_cu_valid_i     (rx_cu_valid_i),
      .rx_cu_i           (rx_cu_i),
      .cu_o              (rx_side_cu),
      .cu_taken_i        (cu_taken_i && !conf_valid),
      .cap_hdr_o         (cap_hdr),
      .cap_data_o        (cap_data)
  );

  assign cu_o = conf_valid ? conf : rx_side_cu;

  `FDL_ASSERT(NoUpdateWhileDown, (link_state_i == LINK_DOWN) |-> !cu_o.cu_valid)

endmodule
