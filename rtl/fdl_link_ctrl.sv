// Link state: down, credit init, up and retrain

`include "fdl_assert.svh"

module fdl_link_ctrl
  import fdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic phy_link_up_i,
    input logic sw_link_down_i,
    input logic sw_retrain_i,
    input logic retrain_req_i,
    input logic rx_retrain_req_i,
    input logic credits_ready_i,
    input logic rx_flit_good_i,

    output link_state_e link_state_o,
    output logic        phy_retrain_o
);

  link_state_e state_q, state_d;
  logic peer_seen_q, peer_seen_d;
  logic retrain;

  // Retrain causes
  assign retrain = sw_retrain_i || retrain_req_i || rx_retrain_req_i;

  // Init ends once the peer has sent a good flit and every credit limit
  always_comb begin
    state_d = state_q;
    peer_seen_d = peer_seen_q;

    case (state_q)
      LINK_DOWN: begin
        peer_seen_d = 1'b0;
        if (phy_link_up_i && !sw_link_down_i) begin
          state_d = LINK_INIT;
        end
      end
      LINK_INIT: begin
        if (rx_flit_good_i) begin
          peer_seen_d = 1'b1;
        end
        if (retrain) begin
          state_d = LINK_RETRAIN;
        end else if (credits_ready_i && (peer_seen_q || rx_flit_good_i)) begin
          state_d = LINK_UP;
        end
      end
      LINK_UP: begin
        if (retrain) begin
          state_d = LINK_RETRAIN;
        end
      end
      default: ;
    endcase

    // PHY loss and the software hold win over everything
    if (!phy_link_up_i || sw_link_down_i) begin
      state_d = LINK_DOWN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LINK_DOWN;
      peer_seen_q <= 1'b0;
    end else begin
      state_q <= state_d;
      peer_seen_q <= peer_seen_d;
    end
  end

  assign link_state_o  = state_q;
  assign phy_retrain_o = (state_q == LINK_RETRAIN);

  `FDL_ASSERT_KNOWN(a_state_known, state_q)
  `FDL_ASSERT(a_up_from_init, state_q == LINK_UP |-> $past(state_q) inside {LINK_INIT, LINK_UP})
  `FDL_ASSERT(
      a_retrain_held,
      state_q == LINK_RETRAIN && phy_link_up_i && !sw_link_down_i |=> state_q == LINK_RETRAIN)
  `FDL_ASSERT(a_down_on_loss, !phy_link_up_i |=> state_q == LINK_DOWN)
  `FDL_COVER(c_retrain, state_q == LINK_RETRAIN)

endmodule
