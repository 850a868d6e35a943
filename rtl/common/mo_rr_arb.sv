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

  // Requests at or above the mask's lowest set bit go first.
  logic [NumReq-1:0] mask_q;
  logic [NumReq-1:0] masked_req;
  logic [NumReq-1:0] masked_grant;
  logic [NumReq-1:0] plain_grant;
  logic [NumReq-1:0] above_grant;

  assign masked_req = req_i & mask_q;
  assign valid_o    = |req_i;

  // LOWEST SET BIT
  always_comb begin
    masked_grant = '0;
    plain_grant  = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      if (masked_req[i] && masked_grant == '0) begin
        masked_grant[i] = 1'b1;
      end
      if (req_i[i] && plain_grant == '0) begin
        plain_grant[i] = 1'b1;
      end
    end
  end

  assign grant_o = (masked_req != '0) ? masked_grant : plain_grant;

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
  always_comb begin
    above_grant = '0;
    for (int unsigned i = 1; i < NumReq; i++) begin
      above_grant[i] = above_grant[i-1] | grant_o[i-1];
    end
  end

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
`endif

endmodule
