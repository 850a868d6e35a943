// Gate-level stand-in for the engine that runs its synthesized netlist under the top-level testbench.
module mo_ufshc
  import mo_pkg::*;
#(
    parameter mo_cfg_t Cfg = MoDefaultCfg,
    parameter type axi_req_t = mo_pkg::axi_req_t,
    parameter type axi_rsp_t = mo_pkg::axi_rsp_t,
    parameter type axil_req_t = mo_pkg::axil_req_t,
    parameter type axil_rsp_t = mo_pkg::axil_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  axil_req_t axil_req_i,
    output axil_rsp_t axil_rsp_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic [Cfg.NumQueues-1:0] irq_o,

    output logic [LinkDataWidth-1:0] link_tx_data_o,
    output logic [LinkKeepWidth-1:0] link_tx_keep_o,
    output logic                     link_tx_last_o,
    output logic                     link_tx_valid_o,
    input  logic                     link_tx_ready_i,

    input  logic [LinkDataWidth-1:0] link_rx_data_i,
    input  logic [LinkKeepWidth-1:0] link_rx_keep_i,
    input  logic                     link_rx_last_i,
    input  logic                     link_rx_valid_i,
    output logic                     link_rx_ready_o,

    output logic link_run_o,
    input  logic link_run_i
);

  // NETLIST
  // The synthesized top is renamed when the gate-level file list is built.
  mo_ufshc_gates u_gates (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axil_req_i     (axil_req_i),
      .axil_rsp_o     (axil_rsp_o),
      .axi_req_o      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i),
      .irq_o          (irq_o),
      .link_tx_data_o (link_tx_data_o),
      .link_tx_keep_o (link_tx_keep_o),
      .link_tx_last_o (link_tx_last_o),
      .link_tx_valid_o(link_tx_valid_o),
      .link_tx_ready_i(link_tx_ready_i),
      .link_rx_data_i (link_rx_data_i),
      .link_rx_keep_i (link_rx_keep_i),
      .link_rx_last_i (link_rx_last_i),
      .link_rx_valid_i(link_rx_valid_i),
      .link_rx_ready_o(link_rx_ready_o),
      .link_run_o     (link_run_o),
      .link_run_i     (link_run_i)
  );

  // CONTROL OUTPUTS
  localparam int unsigned NumControls = 15 + Cfg.NumQueues;

  logic [NumControls-1:0] controls;

  assign controls = {
    axil_rsp_o.aw_ready,
    axil_rsp_o.w_ready,
    axil_rsp_o.b_valid,
    axil_rsp_o.ar_ready,
    axil_rsp_o.r_valid,
    axi_req_o.aw_valid,
    axi_req_o.w_valid,
    axi_req_o.w.last,
    axi_req_o.b_ready,
    axi_req_o.ar_valid,
    axi_req_o.r_ready,
    link_tx_valid_o,
    link_tx_last_o,
    link_rx_ready_o,
    link_run_o,
    irq_o
  };

  // START FROM X
  // The check below only means something if the netlist really starts unknown,
  // so the outputs are sampled before the testbench first asserts reset.
  int unsigned unknown_at_start;

  initial begin
    #100ps;
    unknown_at_start = $countbits(controls, 1'bx, 1'bz);
  end

  // KNOWN FROM RESET ON
  // The testbench already requires every valid and ready to be low in reset, so
  // this check starts at the first edge after reset is released.
  bit          reset_seen;
  int unsigned checked_cycles;
  int unsigned unknown_cycles;

  always @(posedge clk_i) begin
    if (rst_ni === 1'b0) begin
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      checked_cycles++;
      if ($isunknown(controls) || $isunknown(rst_ni)) begin
        unknown_cycles++;
        if (unknown_cycles <= 10)
          $error("gate: control output unknown at %0t: %b", $time, controls);
      end
    end
  end

  final begin
    $display("gate: %0d of %0d control outputs unknown before reset", unknown_at_start,
             NumControls);
    $display("gate: control outputs checked on %0d cycles after reset, unknown on %0d",
             checked_cycles, unknown_cycles);
    if (unknown_at_start == 0) $error("gate: the netlist did not start unknown");
    if (checked_cycles == 0) $error("gate: control outputs were not checked after reset");
  end

endmodule
