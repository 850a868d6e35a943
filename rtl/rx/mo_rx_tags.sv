// Per-tag outstanding grant counts and answer claims of the receive parser.
module mo_rx_tags
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    localparam int unsigned NumTags = Cfg.NumTags,
    localparam int unsigned GrantCountWidth = $clog2(Cfg.GrantsPerTag + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Grants issued and finished
    input  logic                                    grant_up_i,
    input  tag_t                                    grant_up_tag_i,
    input  logic                                    grant_down_i,
    input  tag_t                                    grant_down_tag_i,
    output logic [NumTags-1:0][GrantCountWidth-1:0] grant_count_o,
    output logic [NumTags-1:0]                      grant_held_o,

    // Answers between their check and their event
    input  logic               claim_i,
    input  tag_t               claim_tag_i,
    input  logic               release_i,
    input  tag_t               release_tag_i,
    input  logic               unclaim_i,
    input  tag_t               unclaim_tag_i,
    output logic [NumTags-1:0] claimed_o
);

  logic [NumTags-1:0][GrantCountWidth-1:0] count_q;
  logic [NumTags-1:0]                      claimed_q;

  // EVENT REGISTERS
  // Grants issued and claim changes reach the tags a cycle after the decision,
  // so the decision never waits in front of a per-tag decode. The next header of
  // a tag is decided at least four cycles on, and a grant cannot finish before
  // the cycle after it is issued, so nothing reads the late count.
  logic                                    up_q;
  tag_t                                    up_tag_q;
  logic                                    claim_q;
  tag_t                                    claim_tag_q;
  logic                                    release_q;
  tag_t                                    release_tag_q;
  logic                                    unclaim_q;
  tag_t                                    unclaim_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q      <= 1'b0;
      claim_q   <= 1'b0;
      release_q <= 1'b0;
      unclaim_q <= 1'b0;
    end else begin
      up_q      <= grant_up_i;
      claim_q   <= claim_i;
      release_q <= release_i;
      unclaim_q <= unclaim_i;
    end
  end

  always_ff @(posedge clk_i) begin
    up_tag_q      <= grant_up_tag_i;
    claim_tag_q   <= claim_tag_i;
    release_tag_q <= release_tag_i;
    unclaim_tag_q <= unclaim_tag_i;
  end

  for (genvar t = 0; t < NumTags; t++) begin : gen_tag
    logic up;
    logic down;
    logic set;
    logic clear;

    assign up = up_q && (up_tag_q == TagWidth'(t));
    assign down = grant_down_i && (grant_down_tag_i == TagWidth'(t));
    assign set = claim_q && (claim_tag_q == TagWidth'(t));
    assign clear = (release_q && (release_tag_q == TagWidth'(t)))
                || (unclaim_q && (unclaim_tag_q == TagWidth'(t)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[t]   <= '0;
        claimed_q[t] <= 1'b0;
      end else begin
        if (up && !down) begin
          count_q[t] <= count_q[t] + 1'b1;
        end else if (down && !up) begin
          count_q[t] <= count_q[t] - 1'b1;
        end
        if (set) begin
          claimed_q[t] <= 1'b1;
        end else if (clear) begin
          claimed_q[t] <= 1'b0;
        end
      end
    end

`ifndef SYNTHESIS
    count_over_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     up && !down |-> count_q[t] < GrantCountWidth'(Cfg.GrantsPerTag));
    count_under_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) down && !up |-> count_q[t] != '0);
    claim_once_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) set |-> !claimed_q[t] && !clear);
    release_claimed_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) clear |-> claimed_q[t]);
`endif
  end

  assign grant_count_o = count_q;
  assign claimed_o = claimed_q;

  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      grant_held_o[t] = (count_q[t] != '0);
    end
  end

endmodule
