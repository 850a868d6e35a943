// Link state as the control unit drives it, chosen freely for the proof harnesses.
module mo_link_fv_state
  import mo_link_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input link_state_e next_i,   // state asked for the next cycle
    input logic        heard_i,  // peer heard, taken in Init only
    input logic        busy_i,   // sender still has a frame on the PHY

    output link_state_e state_o,
    output logic        session_o,
    output logic        down_o,
    output logic        session_afc_o
);

  link_state_e state_q;
  link_state_e state_d;
  link_state_e prev_q;
  logic        heard_q;

  // TRANSITIONS
  // Down to Init waits for the sender and never follows the down pulse at once,
  // and Init goes up only once the peer was heard, as the control unit does.
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LinkDown: begin
        if (next_i == LinkInit && !down_o && !busy_i) begin
          state_d = LinkInit;
        end
      end
      LinkInit: begin
        if (next_i == LinkDown || (next_i == LinkUp && heard_q)) begin
          state_d = next_i;
        end
      end
      LinkUp: begin
        if (next_i == LinkDown) begin
          state_d = LinkDown;
        end
      end
      default: state_d = LinkDown;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LinkDown;
      prev_q  <= LinkDown;
      heard_q <= 1'b0;
    end else begin
      state_q <= state_d;
      prev_q  <= state_q;
      heard_q <= state_q == LinkInit && state_d == LinkInit && (heard_q || heard_i);
    end
  end

  // OUTPUTS
  assign state_o       = state_q;
  assign session_o     = state_q == LinkInit && prev_q != LinkInit;
  assign down_o        = state_q == LinkDown && prev_q != LinkDown;
  assign session_afc_o = state_q == LinkUp || (state_q == LinkInit && heard_q);

  // Pairs of successive states that the transitions allow
  always_comb begin
    if (rst_ni) begin
      state_pair : assert (state_q != LinkUp || prev_q != LinkDown);
      state_pair_init : assert (state_q != LinkInit || prev_q != LinkUp);
      heard_in_init : assert (!heard_q || state_q == LinkInit);
    end
  end

endmodule
