module tb_top;
  import tb_top_pkg::*;

  localparam mo_pkg::mo_cfg_t Cfg = mo_pkg::MoDefaultCfg;

  logic clk = 1'b0;
  logic rst_n;

  tb_ctl_if ctl (.clk(clk));

  mo_pkg::axi_req_t axi_req;
  mo_pkg::axi_rsp_t axi_rsp;
  logic [63:0] tx_data;
  logic [7:0] tx_keep;
  logic tx_last;
  logic tx_valid;
  logic tx_ready;
  logic [63:0] rx_data;
  logic [7:0] rx_keep;
  logic rx_last;
  logic rx_valid;
  logic rx_ready;
  logic dut_link_run_in;
  logic dut_link_run_out;
  logic [Cfg.NumQueues-1:0] irq;
  logic [63:0] device_tx_data;
  logic [7:0] device_tx_keep;
  logic device_tx_last;
  logic device_tx_valid;
  logic device_tx_ready;
  logic [63:0] device_rx_data;
  logic [7:0] device_rx_keep;
  logic device_rx_last;
  logic device_rx_valid;
  logic device_rx_ready;
  logic model_rst_n;                         // device models
  logic model_run;
  logic sink_run;
  logic source_run;

  assign rst_n = ctl.rst_n;
  assign ctl.link_run = dut_link_run_out;
  assign ctl.irq = MaxQueues'(irq);

  // CLOCK
  always #5 clk = ~clk;

  // DESIGN UNDER TEST
  mo_ufshc #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .axil_req_i(ctl.axil_req),
    .axil_rsp_o(ctl.axil_rsp),
    .axi_req_o(axi_req),
    .axi_rsp_i(axi_rsp),
    .irq_o(irq),
    .link_tx_data_o(tx_data),
    .link_tx_keep_o(tx_keep),
    .link_tx_last_o(tx_last),
    .link_tx_valid_o(tx_valid),
    .link_tx_ready_i(tx_ready),
    .link_rx_data_i(rx_data),
    .link_rx_keep_i(rx_keep),
    .link_rx_last_i(rx_last),
    .link_rx_valid_i(rx_valid),
    .link_rx_ready_o(rx_ready),
    .link_run_o(dut_link_run_out),
    .link_run_i(dut_link_run_in)
  );

  // MODELS
  tb_axi_mem u_mem (
    .clk_i(clk),
    .rst_ni(rst_n),
    .req_i(axi_req),
    .rsp_o(axi_rsp)
  );

  tb_link_sink u_sink (
    .clk_i(clk),
    .rst_ni(model_rst_n),
    .data_i(device_tx_data),
    .keep_i(device_tx_keep),
    .last_i(device_tx_last),
    .valid_i(device_tx_valid),
    .ready_o(device_tx_ready),
    .run_i(model_run),
    .run_o(sink_run)
  );

  tb_link_source u_source (
    .clk_i(clk),
    .rst_ni(model_rst_n),
    .data_o(device_rx_data),
    .keep_o(device_rx_keep),
    .last_o(device_rx_last),
    .valid_o(device_rx_valid),
    .ready_i(device_rx_ready),
    .run_i(model_run),
    .run_o(source_run)
  );

  // LINK BETWEEN ENGINE AND DEVICE
`ifdef TB_OVER_LINK
  // The device models keep running through a reset of the engine alone, so
  // they take only the first reset of the run.
  initial begin
    model_rst_n = 1'b1;
    @(negedge rst_n);
    model_rst_n = 1'b0;
    @(posedge rst_n);
    model_rst_n = 1'b1;
  end

  // The engine's run output is low in reset and rises at the first edge after it.
  logic engine_was_out_of_reset;
  always @(posedge clk) begin
    if (u_link.bench_rst_n && dut_link_run_out !== (rst_n && engine_was_out_of_reset))
      tb_log::error($sformatf("reset: link_run_o is %b with reset %b now and %b at the last edge", dut_link_run_out, rst_n,
                              engine_was_out_of_reset));
    engine_was_out_of_reset = rst_n;
  end

  tb_link_bridge u_link (
    .clk_i(clk),
    .host_tx_data_i(tx_data),
    .host_tx_keep_i(tx_keep),
    .host_tx_last_i(tx_last),
    .host_tx_valid_i(tx_valid),
    .host_tx_ready_o(tx_ready),
    .host_rx_data_o(rx_data),
    .host_rx_keep_o(rx_keep),
    .host_rx_last_o(rx_last),
    .host_rx_valid_o(rx_valid),
    .host_rx_ready_i(rx_ready),
    .host_run_i(dut_link_run_out),
    .host_run_o(dut_link_run_in),
    .device_tx_data_o(device_tx_data),
    .device_tx_keep_o(device_tx_keep),
    .device_tx_last_o(device_tx_last),
    .device_tx_valid_o(device_tx_valid),
    .device_tx_ready_i(device_tx_ready),
    .device_rx_data_i(device_rx_data),
    .device_rx_keep_i(device_rx_keep),
    .device_rx_last_i(device_rx_last),
    .device_rx_valid_i(device_rx_valid),
    .device_rx_ready_o(device_rx_ready)
  );
`else
  assign model_rst_n = rst_n || ctl.engine_reset_only;
  assign device_tx_data = tx_data;
  assign device_tx_keep = tx_keep;
  assign device_tx_last = tx_last;
  assign device_tx_valid = tx_valid;
  assign tx_ready = device_tx_ready;
  assign rx_data = device_rx_data;
  assign rx_keep = device_rx_keep;
  assign rx_last = device_rx_last;
  assign rx_valid = device_rx_valid;
  assign device_rx_ready = rx_ready;
`endif

  // LINK RUN
  // Over the link the engine's run output goes to the link block, and the
  // models at the device end keep their run input high.
`ifdef TB_OVER_LINK
  assign model_run = 1'b1;
`else
  assign model_run = dut_link_run_out;
  assign dut_link_run_in = sink_run && source_run;

  always @(negedge clk) begin
    if (g_link_run != null)
      g_link_run.step(tx_valid, tx_ready, tx_data, tx_last, rx_valid, rx_ready, rx_last, dut_link_run_out);
  end
`endif

  // RESET AND INTERRUPT CHECKS
  // While reset is low no port may offer or accept a transfer.
  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      if (ctl.axil_rsp.aw_ready !== 1'b0 || ctl.axil_rsp.w_ready !== 1'b0 || ctl.axil_rsp.b_valid !== 1'b0
          || ctl.axil_rsp.ar_ready !== 1'b0 || ctl.axil_rsp.r_valid !== 1'b0)
        tb_log::error("reset: register port offers a transfer while in reset");
      if (axi_req.aw_valid !== 1'b0 || axi_req.w_valid !== 1'b0 || axi_req.ar_valid !== 1'b0
          || axi_req.b_ready !== 1'b0 || axi_req.r_ready !== 1'b0)
        tb_log::error("reset: memory port offers a transfer while in reset");
      if (tx_valid !== 1'b0 || rx_ready !== 1'b0) tb_log::error("reset: link port offers a transfer while in reset");
      if (irq !== '0) tb_log::error("reset: interrupt high while in reset");
    end else if (rst_n === 1'b1) begin
      if ($isunknown(irq)) tb_log::error("irq: unknown interrupt output");
      else if ((MaxQueues'(irq) & ~g_irq_allowed) != '0)
        tb_log::error($sformatf("irq: interrupt 0x%08x on a CQ without IRQ_ENABLE", irq));
    end
  end

  // The run output is low in reset and high from the first cycle after it.
  bit reset_seen = 1'b1;
  always @(posedge clk) begin
    if (rst_n !== 1'b1 || reset_seen) begin
      if (dut_link_run_out !== 1'b0) tb_log::error("reset: link_run_o is not low in reset or at the edge that ends it");
    end else if (dut_link_run_out !== 1'b1) begin
      tb_log::error("reset: link_run_o is not high after reset");
    end
    reset_seen = rst_n !== 1'b1;
  end

  // PORT MONITOR
  always @(posedge clk) begin
    if (g_perf_monitor != null) begin
      g_perf_monitor.sample(rst_n, rx_valid, rx_ready, rx_data, rx_last, tx_valid, tx_ready, tx_data, tx_last);
      g_perf_monitor.sample_axi(rst_n, axi_req, axi_rsp);
    end
  end

  // WATCHDOG
  tb_tests tests;
  longint unsigned cycles;
  always @(posedge clk) begin
    cycles++;
    if (g_cfg != null && cycles > g_cfg.watchdog_cycles) begin
      if (tests != null) tests.report_open();
      tb_log::error($sformatf("watchdog: test still running after %0d cycles", cycles));
      $fatal(1, "watchdog");
    end
  end

  // TEST SELECTION
  initial begin
    string name;
    longint unsigned seed;
    longint unsigned limit;
    tb_perf perf;
    tb_tm_tests recovery;

    ctl.rst_n = 1'b1;
    ctl.engine_reset_only = 1'b0;
    ctl.axil_req = '0;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    tb_log::verbose = $test$plusargs("VERBOSE");
    g_cfg = new(seed);
`ifndef TB_OVER_LINK
    g_link_run = new(seed);
`endif
    if (name == "rw_random" || name == "rw_one_queue") g_cfg.watchdog_cycles = 3_000_000;
`ifdef TB_OVER_LINK
    // The perf tests assert the engine's own latency and throughput, which the
    // link's latency would break, so they are refused here.
    if (name.len() > 5 && name.substr(0, 4) == "perf_") $fatal(1, "test %s is not run over the link", name);
`endif
    if ($value$plusargs("WATCHDOG=%d", limit)) g_cfg.watchdog_cycles = limit;
    if (name.len() > 5 && name.substr(0, 4) == "perf_") begin
      perf = new(ctl, seed);
      tests = perf;
    end else if (name.substr(0, 2) == "tm_" || name.substr(0, 3) == "esc_" || (name.len() > 11 && name.substr(0, 10) == "query_write")
                 || name == "device_lost_prefetch" || name == "dout_answer_list_refill") begin
      recovery = new(ctl, seed);
      tests = recovery;
`ifdef TB_OVER_LINK
    end else if (u_link.runs_test(name)) begin
      tests = u_link.make_tests(ctl, seed);
`endif
    end else begin
      tests = new(ctl, seed);
    end
    $display("test %s seed %0d", name, seed);

    if (!$value$plusargs("RESET_CYCLES=%d", limit)) limit = 10;
    #1 ctl.rst_n = 1'b0;
    repeat (limit) @(posedge clk);
    @(negedge clk);
    ctl.rst_n = 1'b1;

`ifdef TB_OVER_LINK
    u_link.bring_up();
`endif
    tests.run(name);
`ifdef TB_OVER_LINK
    u_link.finish_check();
`endif

    $display("cycles %0d, AXI read beats %0d, write beats %0d, rx stalled %0d of %0d valid cycles",
             cycles, u_mem.read_beats, u_mem.write_beats, u_source.stalled_cycles, u_source.valid_cycles);
    if (tb_log::errors != 0) $fatal(1, "%0d errors", tb_log::errors);
    if (tb_log::checks == 0) $fatal(1, "test %s made no checks", name);
    $display("TEST PASSED %s", name);
    $finish;
  end
endmodule
