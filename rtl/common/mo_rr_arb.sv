// Round-robin arbiter with a combinational grant and a registered priority mask.
module mo_rr_arb #(
    parameter  int unsigned NumReq   = 2,
    localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [  NumReq-1:0] req_i,
    input  logic                accept_i,
    output logic                valid_o,
    output logic [  NumReq-1:0] grant_o,
    output logic [IdxWidth-1:0] grant_idx_o
);

  // Bit i of the result is set when any bit below i is set. The OR runs as a
  // log-depth prefix tree, so wide arbiters do not ripple.
  function automatic logic [2*NumReq-1:0] below_any(input logic [2*NumReq-1:0] bits);
    logic [2*NumReq-1:0] acc;
    acc = '0;
    for (int unsigned i = 1; i < 2 * NumReq; i++) begin
      acc[i] = bits[i-1];
    end
    for (int unsigned span = 1; span < 2 * NumReq; span = span * 2) begin
      acc = acc | (acc << span);
    end
    return acc;
  endfunction

  // Masked requests sit below a second copy of all requests, so the lowest set
  // bit of the double-width vector is the grant and no wide select is needed.
  logic [  NumReq-1:0] mask_q;
  logic [2*NumReq-1:0] both_req;
  logic [2*NumReq-1:0] both_below;
  logic [2*NumReq-1:0] both_grant;
  // The pointer reads only the lower half of the shared prefix function.
  // verilator lint_off UNUSEDSIGNAL
  logic [2*NumReq-1:0] grant_below;
  // verilator lint_on UNUSEDSIGNAL
  logic [  NumReq-1:0] above_grant;

  assign both_req   = {req_i, req_i & mask_q};
  assign valid_o    = |req_i;

  // LOWEST SET BIT
  assign both_below = below_any(both_req);
  assign both_grant = both_req & ~both_below;
  assign grant_o    = both_grant[NumReq-1:0] | both_grant[2*NumReq-1:NumReq];

  // INDEX ENCODE
  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (grant_o[i]) begin
        grant_idx_o = grant_idx_o | IdxWidth'(i);
      end
    end
  end

  // POINTER
  // The grant is one-hot, so the bits above it are those with the grant below them.
  assign grant_below = below_any({NumReq'(0), grant_o});
  assign above_grant = grant_below[NumReq-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (accept_i && valid_o) begin
      mask_q <= above_grant;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Grant shape
  grant_onehot_a :
  assert property (valid_o |-> $onehot(grant_o));
  grant_none_a :
  assert property (!valid_o |-> grant_o == '0);
  grant_requested_a :
  assert property ((grant_o & ~req_i) == '0);
  grant_index_a :
  assert property (valid_o |-> grant_o[grant_idx_o]);
  mask_step_a :
  assert property (accept_i && valid_o |=> mask_q == $past(above_grant));
`endif

endmodule
