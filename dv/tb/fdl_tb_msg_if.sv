// Message port and APB signals of one instance
interface fdl_tb_msg_if;
  import fdl_pkg::*;

  logic tx_valid;
  logic tx_ready;
  logic [TLP_HDR_W-1:0] tx_hdr;
  logic [MSG_DATA_W-1:0] tx_data;
  logic rx_valid;
  logic rx_ready;
  logic [TLP_HDR_W-1:0] rx_hdr;
  logic [MSG_DATA_W-1:0] rx_data;
endinterface
