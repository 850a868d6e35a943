// Lint top for the link-layer engine built with the small configuration.
module mo_link_small
  import mo_link_pkg::*;
#(
    localparam mo_link_cfg_t Cfg = MoLinkSmallCfg
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  axil_req_t                 axil_req_i,
    output axil_rsp_t                 axil_rsp_o,
    output logic                      irq_o,
    input  logic      [WordWidth-1:0] up_tx_data_i,
    input  logic      [KeepWidth-1:0] up_tx_keep_i,
    input  logic                      up_tx_last_i,
    input  logic                      up_tx_valid_i,
    output logic                      up_tx_ready_o,
    output logic      [WordWidth-1:0] up_rx_data_o,
    output logic      [KeepWidth-1:0] up_rx_keep_o,
    output logic                      up_rx_last_o,
    output logic                      up_rx_valid_o,
    input  logic                      up_rx_ready_i,
    output logic                      up_run_o,
    input  logic                      up_run_i,
    output logic      [WordWidth-1:0] phy_tx_data_o,
    output logic                      phy_tx_ctrl_o,
    output logic                      phy_tx_valid_o,
    input  logic                      phy_tx_ready_i,
    input  logic      [WordWidth-1:0] phy_rx_data_i,
    input  logic                      phy_rx_ctrl_i,
    input  logic                      phy_rx_err_i,
    input  logic                      phy_rx_valid_i
);

  mo_link #(
      .Cfg(Cfg)
  ) u_link (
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

endmodule
