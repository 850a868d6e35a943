`include "tb_link_peer_types.svh"

module tb_link_peer;
  import mo_link_pkg::*;

  logic clk = 1'b0;
  logic rst_n;

  axil_req_t axil_req = '0;
  axil_rsp_t axil_rsp;
  logic irq;
  logic up_tx_ready;
  logic [63:0] up_rx_data;
  logic [7:0] up_rx_keep;
  logic up_rx_last;
  logic up_rx_valid;
  logic up_run;
  logic [63:0] phy_tx_data;
  logic phy_tx_ctrl;
  logic phy_tx_valid;

  // CLOCK
  always #1 clk = ~clk;

  `include "tb_link_peer_env.svh"
  `include "tb_link_peer_tests.svh"

  // DESIGN UNDER TEST
  mo_link u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axil_req_i(axil_req),
      .axil_rsp_o(axil_rsp),
      .irq_o(irq),
      .up_tx_data_i(up_tx_data),
      .up_tx_keep_i(up_tx_keep),
      .up_tx_last_i(up_tx_last),
      .up_tx_valid_i(up_tx_valid),
      .up_tx_ready_o(up_tx_ready),
      .up_rx_data_o(up_rx_data),
      .up_rx_keep_o(up_rx_keep),
      .up_rx_last_o(up_rx_last),
      .up_rx_valid_o(up_rx_valid),
      .up_rx_ready_i(up_rx_ready),
      .up_run_o(up_run),
      .up_run_i(engine_run),
      .phy_tx_data_o(phy_tx_data),
      .phy_tx_ctrl_o(phy_tx_ctrl),
      .phy_tx_valid_o(phy_tx_valid),
      .phy_tx_ready_i(phy_tx_ready),
      .phy_rx_data_i(phy_rx_data),
      .phy_rx_ctrl_i(phy_rx_ctrl),
      .phy_rx_err_i(phy_rx_err),
      .phy_rx_valid_i(phy_rx_valid)
  );

  // TEST SELECTION
  initial begin
    // Reset starts with an edge, so that the asynchronous reset acts from the first cycle.
    #0.1 dut_reset_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "bringup_basic";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    verbose   = $test$plusargs("VERBOSE");
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hD1B5_4A32_D192_ED03);
    if (rng_state == 0) rng_state = 1;
    if (test_known(test_name)) begin
      test_ready = 1'b1;
      wait (test_done);
    end else check(1'b0, $sformatf("no test named %s", test_name));
    wait_cycles(20);
    // In Verilator this process carries on past $finish until it next waits, so the
    // failing branch must not follow the passing one unguarded.
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("%0d errors in %0d checks", errors, checks);
      $display("TEST FAILED %s", test_name);
      $fatal(1, "test failed");
    end
  end

  // PORT ASSERTIONS
  property held_while_stalled(logic valid, logic ready, logic [72:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  phy_tx_held :
  assert property (held_while_stalled(phy_tx_valid, phy_tx_ready, {9'b0, phy_tx_ctrl, phy_tx_data}))
  else $error("PHY transmit word changed or withdrawn while stalled");

  // A reset of the engine ends its open packet, and the beat offered then may be withdrawn.
  up_rx_held :
  assert property (@(posedge clk) disable iff (!rst_n || engine_idle)
    up_rx_valid && !up_rx_ready |=> up_rx_valid && $stable(
      {up_rx_last, up_rx_keep, up_rx_data}
  ))
  else $error("upper receive beat changed or withdrawn while stalled");

  run_follows_reset :
  assert property (@(posedge clk) up_run == (rst_n && $past(rst_n)))
  else $error("up_run_o not low in reset and high from the first cycle after it");

  quiet_after_engine_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(!engine_run) |-> !up_tx_ready && !up_rx_valid)
  else $error("upper stream ready or valid in a cycle after up_run_i was low");

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n) axil_rsp.b_valid && !axil_req.b_ready |=> axil_rsp.b_valid)
  else $error("write response withdrawn");

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    axil_rsp.r_valid && !axil_req.r_ready |=> axil_rsp.r_valid && $stable(
      axil_rsp.r_data
  ))
  else $error("read response changed or withdrawn");

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !up_tx_ready && !up_rx_valid && !phy_tx_valid && !irq
    && !axil_rsp.aw_ready && !axil_rsp.w_ready && !axil_rsp.b_valid && !axil_rsp.ar_ready && !axil_rsp.r_valid)
  else $error("a port offers or accepts a transfer in reset");

  known_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        up_tx_ready,
        up_rx_valid,
        phy_tx_valid,
        irq,
        axil_rsp.aw_ready,
        axil_rsp.w_ready,
        axil_rsp.b_valid,
        axil_rsp.ar_ready,
        axil_rsp.r_valid
      }
  ))
  else $error("unknown handshake output");

  known_phy_word :
  assert property (@(posedge clk) disable iff (!rst_n) phy_tx_valid |-> !$isunknown(
      {phy_tx_ctrl, phy_tx_data}
  ))
  else $error("unknown PHY transmit word");

  known_up_beat :
  assert property (@(posedge clk) disable iff (!rst_n) up_rx_valid |-> !$isunknown(
      {up_rx_last, up_rx_keep, up_rx_data}
  ))
  else $error("unknown upper receive beat");

endmodule
