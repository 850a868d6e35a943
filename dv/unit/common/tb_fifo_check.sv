// Checks mo_fifo or mo_skid against a queue model under random traffic and flushes.
module tb_fifo_check #(
    parameter int unsigned Depth = 4,
    parameter bit UseSkid = 1'b0,
    parameter bit RingOutput = 1'b0,
    parameter int unsigned Salt = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  int unsigned seed_i,
    output int unsigned errors_o,
    output int unsigned moved_o
);

  typedef logic [15:0] data_t;
  localparam int unsigned Capacity = UseSkid ? 2 : Depth;

  logic                          in_valid;
  logic                          in_ready;
  data_t                         in_data;
  logic                          out_valid;
  logic                          out_ready;
  data_t                         out_data;
  logic                          flush;
  logic  [$clog2(Depth + 1)-1:0] count;

  if (UseSkid) begin : gen_skid
    mo_skid #(
        .data_t(data_t)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data)
    );
    assign count = '0;
  end else begin : gen_fifo
    mo_fifo #(
        .data_t    (data_t),
        .Depth     (Depth),
        .RingOutput(RingOutput)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end

  tb_rand::xorshift rng;
  data_t            model     [$];
  data_t            next_data;
  int unsigned      in_pct;
  int unsigned      out_pct;
  int unsigned      cycle;

  task automatic error(string what);
    errors_o++;
    if (errors_o < 10) begin
      $error("%m: %s (model holds %0d)", what, model.size());
    end
  endtask

  initial begin
    errors_o = 0;
    moved_o  = 0;
    rng      = new(seed_i ^ (Salt * 32'h9e37_79b9));
  end

  // Traffic phases change the offered and accepted rates every 500 cycles.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
      flush     <= 1'b0;
      next_data <= 16'(Salt << 12);
      cycle     <= 0;
      in_pct    <= 50;
      out_pct   <= 50;
    end else begin
      cycle <= cycle + 1;
      if (cycle % 500 == 0) begin
        in_pct  <= (rng.next() % 3 == 0) ? 100 : 20 + rng.next() % 80;
        out_pct <= (rng.next() % 3 == 0) ? 100 : 20 + rng.next() % 80;
      end

      // Compare with the state during the cycle that just ended
      if (in_ready !== (model.size() < Capacity)) error("in_ready mismatch");
      if (out_valid !== (model.size() != 0)) error("out_valid mismatch");
      if (!UseSkid && 32'(count) != model.size()) error("count mismatch");
      if (out_valid && model.size() != 0 && out_data !== model[0]) begin
        error($sformatf("data %h, expected %h", out_data, model[0]));
      end

      // Apply this edge's handshakes
      if (out_valid && out_ready && model.size() != 0) begin
        void'(model.pop_front());
        moved_o <= moved_o + 1;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
      if (flush) begin
        model.delete();
      end

      // Next stimulus, holding an offer that was not taken
      if (!(in_valid && !in_ready) || flush) begin
        in_valid  <= rng.chance(in_pct);
        in_data   <= next_data;
        next_data <= next_data + 1'b1;
      end
      out_ready <= rng.chance(out_pct);
      flush     <= !UseSkid && rng.chance(1);
    end
  end

endmodule
