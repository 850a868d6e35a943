// Register slice that keeps full throughput with a registered ready.
module mo_skid #(
    parameter type data_t = logic
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  logic  main_valid_q;
  data_t main_data_q;
  logic  skid_valid_q;
  data_t skid_data_q;
  logic  push;
  logic  main_load;

  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_data_q;

  assign push        = in_valid_i && in_ready_o;
  assign main_load   = !main_valid_q || out_ready_i;

  // VALID FLAGS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (main_load) begin
        main_valid_q <= skid_valid_q || push;
      end
      if (main_load) begin
        skid_valid_q <= 1'b0;
      end else if (push) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (main_load) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (push && !main_load) begin
      skid_data_q <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Slice state
  skid_only_when_full_a :
  assert property (skid_valid_q |-> main_valid_q);
  // Handshakes
  out_stable_a :
  assert property (out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o));
  in_stable_a :
  assert property (in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i));
`endif

endmodule
