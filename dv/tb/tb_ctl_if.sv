interface tb_ctl_if (
  input logic clk
);
  logic rst_n;
  mo_pkg::axil_req_t axil_req;
  mo_pkg::axil_rsp_t axil_rsp;
  logic [tb_top_pkg::MaxQueues-1:0] irq;
  logic link_run;                            // the engine's run output
  bit engine_reset_only;                     // link models stay out of the next reset

  int unsigned writes_open;
  int unsigned reads_open;
  bit b_held;
  bit r_held;
  logic [1:0] b_resp_held;
  logic [31:0] r_data_held;
  logic [1:0] r_resp_held;

  // AXI4-LITE SUBORDINATE CHECKS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open = 0;
      reads_open = 0;
      b_held = 1'b0;
      r_held = 1'b0;
    end else begin
      if ($isunknown({axil_rsp.aw_ready, axil_rsp.w_ready, axil_rsp.b_valid, axil_rsp.ar_ready, axil_rsp.r_valid}))
        tb_top_pkg::tb_log::error("axil: unknown ready or valid");

      if (b_held && (!axil_rsp.b_valid || axil_rsp.b_resp != b_resp_held))
        tb_top_pkg::tb_log::error("axil: b_valid dropped or b_resp changed before b_ready");
      if (r_held && (!axil_rsp.r_valid || axil_rsp.r_data != r_data_held || axil_rsp.r_resp != r_resp_held))
        tb_top_pkg::tb_log::error("axil: r_valid dropped or r_data changed before r_ready");

      if (axil_req.aw_valid && axil_rsp.aw_ready) writes_open++;
      if (axil_req.ar_valid && axil_rsp.ar_ready) reads_open++;
      if (axil_rsp.b_valid && axil_req.b_ready) begin
        if (writes_open == 0) tb_top_pkg::tb_log::error("axil: write response without a write");
        else writes_open--;
      end
      if (axil_rsp.r_valid && axil_req.r_ready) begin
        if (reads_open == 0) tb_top_pkg::tb_log::error("axil: read data without a read");
        else reads_open--;
      end

      b_held = axil_rsp.b_valid && !axil_req.b_ready;
      r_held = axil_rsp.r_valid && !axil_req.r_ready;
      b_resp_held = axil_rsp.b_resp;
      r_data_held = axil_rsp.r_data;
      r_resp_held = axil_rsp.r_resp;
    end
  end
endinterface
