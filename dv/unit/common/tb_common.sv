// Self-checking testbench for the FIFO, skid buffer, arbiter and RAM wrappers.
module tb_common;

  import mo_ram_pkg::*;

  localparam int unsigned NumChecks = 27;
  localparam int unsigned RunCycles = 20000;
  localparam int unsigned ResetCycle = 9000;

  logic        clk;
  logic        rst_n;
  int unsigned seed;
  int unsigned errors    [NumChecks];
  int unsigned moved     [NumChecks];
  string       test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "common";
  end

  // FIFOS AND SKID BUFFER
  tb_fifo_check #(
      .Depth(1),
      .Salt (1)
  ) u_fifo1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[0]),
      .moved_o(moved[0])
  );
  tb_fifo_check #(
      .Depth(2),
      .Salt (2)
  ) u_fifo2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[1]),
      .moved_o(moved[1])
  );
  tb_fifo_check #(
      .Depth(3),
      .Salt (3)
  ) u_fifo3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[2]),
      .moved_o(moved[2])
  );
  tb_fifo_check #(
      .Depth(8),
      .Salt (4)
  ) u_fifo8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[3]),
      .moved_o(moved[3])
  );
  tb_fifo_check #(
      .Depth(2),
      .UseSkid(1'b1),
      .Salt(5)
  ) u_skid (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[4]),
      .moved_o(moved[4])
  );

  // FIFOS READ FROM THE RING
  tb_fifo_check #(
      .Depth(1),
      .RingOutput(1'b1),
      .Salt(24)
  ) u_ring_fifo1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[23]),
      .moved_o(moved[23])
  );
  tb_fifo_check #(
      .Depth(2),
      .RingOutput(1'b1),
      .Salt(25)
  ) u_ring_fifo2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[24]),
      .moved_o(moved[24])
  );
  tb_fifo_check #(
      .Depth(3),
      .RingOutput(1'b1),
      .Salt(26)
  ) u_ring_fifo3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[25]),
      .moved_o(moved[25])
  );
  tb_fifo_check #(
      .Depth(8),
      .RingOutput(1'b1),
      .Salt(27)
  ) u_ring_fifo8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[26]),
      .moved_o(moved[26])
  );

  // ARBITERS
  tb_arb_check #(
      .NumReq(1),
      .Salt  (6)
  ) u_arb1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[5]),
      .moved_o(moved[5])
  );
  tb_arb_check #(
      .NumReq(3),
      .Salt  (7)
  ) u_arb3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[6]),
      .moved_o(moved[6])
  );
  tb_arb_check #(
      .NumReq(32),
      .Salt  (8)
  ) u_arb32 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .seed_i(seed),
      .errors_o(errors[7]),
      .moved_o(moved[7])
  );

  // ONE-PORT RAMS
  tb_ram_check #(
      .Width(16),
      .Depth(8),
      .Salt (9)
  ) u_sp_flops (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[8]),
      .moved_o(moved[8])
  );
  tb_ram_check #(
      .Width(256),
      .Depth(256),
      .ExpectMacro(SpRam256x256),
      .Salt(10)
  ) u_sp_256x256 (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[9]),
      .moved_o(moved[9])
  );
  tb_ram_check #(
      .Width(256),
      .Depth(32),
      .ExpectMacro(SpRam128x64),
      .Salt(11)
  ) u_sp_shallow (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[10]),
      .moved_o(moved[10])
  );
  tb_ram_check #(
      .Width(120),
      .Depth(256),
      .ExpectMacro(SpRam256x128),
      .Salt(12)
  ) u_sp_256x128 (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[11]),
      .moved_o(moved[11])
  );
  tb_ram_check #(
      .Width(64),
      .Depth(256),
      .ExpectMacro(SpRam256x64),
      .Salt(13)
  ) u_sp_256x64 (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[12]),
      .moved_o(moved[12])
  );
  tb_ram_check #(
      .Width(32),
      .Depth(200),
      .ExpectMacro(SpRam256x32),
      .Salt(14)
  ) u_sp_256x32 (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[13]),
      .moved_o(moved[13])
  );
  tb_ram_check #(
      .Width(34),
      .Depth(256),
      .ExpectMacro(SpRam256x34),
      .Salt(15)
  ) u_sp_256x34 (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[14]),
      .moved_o(moved[14])
  );
  tb_ram_check #(
      .Width(100),
      .Depth(300),
      .ExpectMacro(SpRam128x64),
      .Salt(16)
  ) u_sp_128x64 (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[15]),
      .moved_o(moved[15])
  );
  tb_ram_check #(
      .Width(39),
      .Depth(1500),
      .ExpectMacro(SpRam2048x39),
      .Salt(17)
  ) u_sp_2048x39 (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[16]),
      .moved_o(moved[16])
  );

  // TWO-PORT RAMS
  tb_ram_check #(
      .Width(16),
      .Depth(8),
      .TwoPort(1'b1),
      .Salt(18)
  ) u_2p_flops (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[17]),
      .moved_o(moved[17])
  );
  tb_ram_check #(
      .Width(64),
      .Depth(128),
      .TwoPort(1'b1),
      .ExpectMacro(TpRegfile128x64),
      .Salt(19)
  ) u_2p_128x64 (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[18]),
      .moved_o(moved[18])
  );
  tb_ram_check #(
      .Width(128),
      .Depth(64),
      .TwoPort(1'b1),
      .ExpectMacro(TpRegfile64x64),
      .Salt(20)
  ) u_2p_64x64 (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[19]),
      .moved_o(moved[19])
  );
  tb_ram_check #(
      .Width(92),
      .Depth(64),
      .TwoPort(1'b1),
      .ExpectMacro(TpRegfile32x46),
      .Salt(21)
  ) u_2p_32x46 (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[20]),
      .moved_o(moved[20])
  );
  tb_ram_check #(
      .Width(70),
      .Depth(300),
      .TwoPort(1'b1),
      .ExpectMacro(TpRegfile128x64),
      .Salt(22)
  ) u_2p_banked (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[21]),
      .moved_o(moved[21])
  );
  tb_ram_check #(
      .Width(8),
      .Depth(1),
      .TwoPort(1'b1),
      .Salt(23)
  ) u_2p_single (
      .clk_i(clk),
      .seed_i(seed),
      .errors_o(errors[22]),
      .moved_o(moved[22])
  );

  // RUN
  initial begin
    automatic int unsigned total_errors = 0;
    automatic int unsigned idle_checks = 0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // A reset in mid-traffic, released away from the clock edge
    repeat (ResetCycle) @(posedge clk);
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    repeat (RunCycles - ResetCycle) @(posedge clk);

    // Every checker must have moved data, or its checks proved nothing
    for (int unsigned i = 0; i < NumChecks; i++) begin
      total_errors += errors[i];
      if (moved[i] < 100) begin
        idle_checks++;
        $error("checker %0d completed only %0d transfers", i, moved[i]);
      end
    end
    $display("common: seed %0d, %0d errors", seed, total_errors);
    if (total_errors == 0 && idle_checks == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s", test_name);
    end
    $finish;
  end

endmodule
