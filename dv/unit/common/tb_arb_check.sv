// Checks mo_rr_arb against a round-robin reference under random requests.
module tb_arb_check #(
    parameter int unsigned NumReq = 4,
    parameter int unsigned Salt   = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  int unsigned seed_i,
    output int unsigned errors_o,
    output int unsigned moved_o
);

  localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1;

  logic [  NumReq-1:0] req;
  logic                accept;
  logic                valid;
  logic [  NumReq-1:0] grant;
  logic [IdxWidth-1:0] grant_idx;

  mo_rr_arb #(
      .NumReq(NumReq)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .accept_i   (accept),
      .valid_o    (valid),
      .grant_o    (grant),
      .grant_idx_o(grant_idx)
  );

  tb_rand::xorshift rng;
  int unsigned      last;
  int unsigned      density;

  task automatic error(string what);
    errors_o++;
    if (errors_o < 10) begin
      $error("%m: %s", what);
    end
  endtask

  function automatic int expected_grant(logic [NumReq-1:0] requests, int unsigned previous);
    for (int unsigned step = 1; step <= NumReq; step++) begin
      int unsigned candidate = (previous + step) % NumReq;
      if (requests[candidate]) return int'(candidate);
    end
    return -1;
  endfunction

  initial begin
    errors_o = 0;
    moved_o  = 0;
    rng      = new(seed_i ^ (Salt * 32'h85eb_ca6b));
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last    <= NumReq - 1;
      req     <= '0;
      accept  <= 1'b0;
      density <= 50;
    end else begin
      automatic int expected = expected_grant(req, last);

      if (valid !== (expected >= 0)) error("valid mismatch");
      if (expected >= 0) begin
        if (32'(grant_idx) != 32'(expected)) begin
          error($sformatf("granted %0d, expected %0d, requests %b", grant_idx, expected, req));
        end
        if (grant !== NumReq'(1) << expected) error("grant vector mismatch");
        if (accept) begin
          last <= expected;
          moved_o <= moved_o + 1;
        end
      end else if (grant !== '0) begin
        error("grant without request");
      end

      if (rng.chance(1)) density <= 5 + rng.next() % 95;
      for (int unsigned i = 0; i < NumReq; i++) begin
        req[i] <= rng.chance(density);
      end
      accept <= rng.chance(70);
    end
  end

endmodule
