// Charge of new frames on the PHY transmit port held against the credit limits received.
module mo_link_fv_credit_check
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    input link_state_e state_i,
    input logic        session_i,
    input logic        session_afc_i,
    input rx_ctrl_t    rx_ctrl_i,

    input logic [WordWidth-1:0] phy_data_i,
    input logic                 phy_ctrl_i,
    input logic                 phy_valid_i,
    input logic                 phy_ready_i
);

  localparam credit_t HalfSpace = credit_t'(1 << (CreditWidth - 1));

  // START WORDS OFFERED
  // A start word is looked at in the first cycle it is offered. A new frame
  // carries the next number of the session, and a replay an older one. Words
  // can wait in the sender's output queue, so a new frame may be offered after
  // the link left Up, but never in a session that was not up.
  logic    waiting_q;  // a word was offered and not taken
  logic    offer;
  seq_t    offer_seq;
  bytes_t  offer_bytes;
  credit_t charge;
  logic    new_frame;
  seq_t    next_q;

  assign offer = phy_valid_i && !waiting_q && phy_ctrl_i && phy_data_i[TypeLsb+:8] == TypeStart;
  assign offer_seq = phy_data_i[SeqLsb+:SeqWidth];
  assign offer_bytes = bytes_t'(phy_data_i[CountLsb+:8]) + 1'b1;
  assign charge = frame_charge(offer_bytes);
  assign new_frame = offer && offer_seq == next_q;

  // LIMITS RECEIVED
  // A limit that moved back is not taken, so the check holds whether the
  // sender ignores it or goes down on it.
  logic    afc_seen_q;
  credit_t limit_q;
  credit_t sent_q;  // charge of new frames in this session
  credit_t slack;
  logic    limit_taken;
  logic    been_up_q;  // the session has been up

  assign limit_taken = rx_ctrl_i.afc && session_afc_i
                    && (!afc_seen_q || credit_t'(rx_ctrl_i.limit - limit_q) < HalfSpace);
  assign slack = limit_q - sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q  <= 1'b0;
      been_up_q  <= 1'b0;
      afc_seen_q <= 1'b0;
      limit_q    <= '0;
      sent_q     <= '0;
      next_q     <= '0;
    end else begin
      waiting_q <= phy_valid_i && !phy_ready_i;
      if (session_i) begin
        been_up_q  <= 1'b0;
        afc_seen_q <= 1'b0;
        limit_q    <= '0;
        sent_q     <= '0;
        next_q     <= '0;
      end else begin
        if (state_i == LinkUp) begin
          been_up_q <= 1'b1;
        end
        if (limit_taken) begin
          afc_seen_q <= 1'b1;
          limit_q    <= rx_ctrl_i.limit;
        end
        if (new_frame) begin
          sent_q <= sent_q + charge;
          next_q <= next_q + 1'b1;
        end
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (new_frame) begin
        new_after_afc : assert (afc_seen_q);
        new_within_credit : assert (charge <= slack);
        new_in_session : assert (been_up_q || state_i == LinkUp);
      end
      if (offer) begin
        offer_in_window : assert (seq_t'(next_q - offer_seq) <= seq_t'(Cfg.TableDepth));
      end
    end
  end

  // The peer never advertises more than half the credit space beyond the charge
  // sent, and its limits never move back. A limit that moves back ends the
  // session, which the free link state of the proofs does not follow. Every AFC
  // is held to this, since the sender may ignore ones that the check takes.
  always_comb begin
    if (rst_ni && rx_ctrl_i.afc && session_afc_i) begin
      assume (credit_t'(rx_ctrl_i.limit - sent_q) < HalfSpace);
      assume (!afc_seen_q || credit_t'(rx_ctrl_i.limit - limit_q) < HalfSpace);
    end
  end
`else
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); new_after_afc_a :
  assert property (new_frame |-> afc_seen_q);
  new_within_credit_a :
  assert property (new_frame |-> charge <= slack);
  new_in_session_a :
  assert property (new_frame |-> been_up_q || state_i == LinkUp);
  offer_in_window_a :
  assert property (offer |-> seq_t'(next_q - offer_seq) <= seq_t'(Cfg.TableDepth));
  peer_credit_a :
  assert property (limit_taken |-> credit_t'(rx_ctrl_i.limit - sent_q) < HalfSpace);
`endif

endmodule
