module mo_cov_errlog #(
    parameter int unsigned NumSrc = 6
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic            [NumSrc-1:0] err_valid_i,
    input mo_pkg::err_ev_t [NumSrc-1:0] err_i,
    input logic            [       1:0] late_i
);
  logic [255:0] logged;

  always_comb begin
    logged = '0;
    for (int s = 0; s < int'(NumSrc); s++) if (err_valid_i[s]) logged[err_i[s].code] = 1'b1;
  end

  // COVER POINTS
  err_rx_direction_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h10]);
  err_rx_offset_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h11]);
  err_rx_past_length_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h12]);
  err_rx_zero_length_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h13]);
  err_rx_grant_limit_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h14]);
  err_rx_malformed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h15]);
  err_rx_answer_kind_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h16]);
  err_rx_unknown_type_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h17]);
  err_rx_rtt_aborting_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h18]);
  err_axi_data_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h20]);
  err_axi_list_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h21]);
  err_axi_descriptor_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h22]);
  err_axi_entry_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h23]);
  err_dout_padded_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h24]);
  err_list_entry_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h25]);
  err_doorbell_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h40]);
  err_tm_busy_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h41]);
  err_tm_timeout_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h42]);
  err_device_lost_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h43]);
  err_cmd_timeout_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) logged[8'h44]);
  late_traffic_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |late_i);
endmodule

module mo_cov_tm (
    input logic clk_i,
    input logic rst_ni,
    input logic late_i
);
  tm_late_answer_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_i);
endmodule

bind mo_regs_errlog mo_cov_errlog #(
    .NumSrc(NumSrc)
) u_cov_errlog (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .err_valid_i(err_valid_i),
    .err_i      (err_i),
    .late_i     (late_i)
);

bind mo_tm mo_cov_tm u_cov_tm (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .late_i(late_o)
);
