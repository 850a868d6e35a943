module tb_cov_points (
    input logic clk_i
);
  import tb_top_pkg::*;

  int unsigned count_q[CovEventCount];
  int unsigned count_prev_q[CovEventCount];
  logic [CovEventCount-1:0] seen;

  // The counters move inside class code at any point of a cycle, so they are
  // registered twice and a change between the two copies is the event.
  always_ff @(posedge clk_i) begin
    count_q <= g_cov_events;
    count_prev_q <= count_q;
  end

  always_comb for (int e = 0; e < int'(CovEventCount); e++) seen[e] = count_q[e] != count_prev_q[e];

  // COVER POINTS
  scatter_one_byte_entry_c :
  cover property (@(posedge clk_i) seen[CovOneByteEntry]);
  burst_split_4k_c :
  cover property (@(posedge clk_i) seen[CovBurstSplit4k]);
  tm_target_queued_c :
  cover property (@(posedge clk_i) seen[CovTmTargetQueued]);
  tm_target_sent_c :
  cover property (@(posedge clk_i) seen[CovTmTargetSent]);
  tm_target_mid_data_c :
  cover property (@(posedge clk_i) seen[CovTmTargetMidData]);
  tm_target_grants_held_c :
  cover property (@(posedge clk_i) seen[CovTmTargetGrantsHeld]);
  tm_target_answered_c :
  cover property (@(posedge clk_i) seen[CovTmTargetAnswered]);
endmodule

bind tb_top tb_cov_points u_tb_cov_points (.clk_i(clk));
