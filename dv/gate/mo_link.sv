// Gate-level stand-in for the link engine that runs its synthesized netlist under the link benches.
module mo_link
  import mo_link_pkg::*;
#(
    parameter mo_link_cfg_t Cfg = MoLinkDefaultCfg,
    parameter type axil_req_t = mo_link_pkg::axil_req_t,
    parameter type axil_rsp_t = mo_link_pkg::axil_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  axil_req_t axil_req_i,
    output axil_rsp_t axil_rsp_o,
    output logic      irq_o,

    input  logic [WordWidth-1:0] up_tx_data_i,
    input  logic [KeepWidth-1:0] up_tx_keep_i,
    input  logic                 up_tx_last_i,
    input  logic                 up_tx_valid_i,
    output logic                 up_tx_ready_o,

    output logic [WordWidth-1:0] up_rx_data_o,
    output logic [KeepWidth-1:0] up_rx_keep_o,
    output logic                 up_rx_last_o,
    output logic                 up_rx_valid_o,
    input  logic                 up_rx_ready_i,

    output logic up_run_o,
    input  logic up_run_i,

    output logic [WordWidth-1:0] phy_tx_data_o,
    output logic                 phy_tx_ctrl_o,
    output logic                 phy_tx_valid_o,
    input  logic                 phy_tx_ready_i,

    input logic [WordWidth-1:0] phy_rx_data_i,
    input logic                 phy_rx_ctrl_i,
    input logic                 phy_rx_err_i,
    input logic                 phy_rx_valid_i
);

  // The netlist holds the default configuration only.
  if (Cfg != MoLinkDefaultCfg) begin : gen_bad_cfg
    $error("gate: the link netlist is synthesized at the default configuration");
  end

  // NETLIST
  // The synthesized top is renamed when the gate-level file list is built.
  mo_link_gates u_gates (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axil_req_i    (axil_req_i),
      .axil_rsp_o    (axil_rsp_o),
      .irq_o         (irq_o),
      .up_tx_data_i  (up_tx_data_i),
      .up_tx_keep_i  (up_tx_keep_i),
      .up_tx_last_i  (up_tx_last_i),
      .up_tx_valid_i (up_tx_valid_i),
      .up_tx_ready_o (up_tx_ready_o),
      .up_rx_data_o  (up_rx_data_o),
      .up_rx_keep_o  (up_rx_keep_o),
      .up_rx_last_o  (up_rx_last_o),
      .up_rx_valid_o (up_rx_valid_o),
      .up_rx_ready_i (up_rx_ready_i),
      .up_run_o      (up_run_o),
      .up_run_i      (up_run_i),
      .phy_tx_data_o (phy_tx_data_o),
      .phy_tx_ctrl_o (phy_tx_ctrl_o),
      .phy_tx_valid_o(phy_tx_valid_o),
      .phy_tx_ready_i(phy_tx_ready_i),
      .phy_rx_data_i (phy_rx_data_i),
      .phy_rx_ctrl_i (phy_rx_ctrl_i),
      .phy_rx_err_i  (phy_rx_err_i),
      .phy_rx_valid_i(phy_rx_valid_i)
  );

  // CONTROL OUTPUTS
  localparam int unsigned NumControls = 12;

  logic [NumControls-1:0] controls;

  assign controls = {
    axil_rsp_o.aw_ready,
    axil_rsp_o.w_ready,
    axil_rsp_o.b_valid,
    axil_rsp_o.ar_ready,
    axil_rsp_o.r_valid,
    up_tx_ready_o,
    up_rx_valid_o,
    up_rx_last_o,
    up_run_o,
    phy_tx_valid_o,
    phy_tx_ctrl_o,
    irq_o
  };

  // START FROM X
  // The outputs are sampled before the testbench first asserts reset, so the
  // check below is known to start from an unknown netlist.
  int unsigned unknown_at_start;

  initial begin
    #100ps;
    unknown_at_start = $countbits(controls, 1'bx, 1'bz);
  end

  // KNOWN FROM RESET ON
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
          $error("gate: link control output unknown at %0t: %b", $time, controls);
      end
    end
  end

  final begin
    $display("gate: %m: %0d of %0d control outputs unknown before reset", unknown_at_start,
             NumControls);
    $display("gate: %m: control outputs checked on %0d cycles after reset, unknown on %0d",
             checked_cycles, unknown_cycles);
    if (unknown_at_start == 0) $error("gate: the link netlist did not start unknown");
    if (checked_cycles == 0) $error("gate: link control outputs were not checked after reset");
  end

endmodule
