// Proof harness for the register slice passing every beat on once, in order and unchanged.
module mo_fv_skid_order
  import mo_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       in_valid_i,
    input link_beat_t in_data_i,
    input logic       out_ready_i,

    // Marks the accepted beat that is watched, once per trace
    input logic watch_i
);

  logic       in_ready;
  logic       out_valid;
  link_beat_t out_data;

  // UNIT
  mo_skid #(
      .data_t(link_beat_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // WATCHED BEAT
  // The watched beat is held with the number of beats still ahead of it.
  logic             in_fire;
  logic             out_fire;
  logic             watch_in;
  logic       [1:0] count_q;  // beats accepted and not yet sent
  logic             armed_q;  // watched beat accepted and not yet sent
  logic             done_q;
  logic       [1:0] ahead_q;
  link_beat_t       watch_data_q;

  assign in_fire  = in_valid_i && in_ready;
  assign out_fire = out_valid && out_ready_i;
  assign watch_in = in_fire && watch_i && !armed_q && !done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      armed_q <= 1'b0;
      done_q  <= 1'b0;
      ahead_q <= '0;
    end else begin
      count_q <= count_q + 2'(in_fire) - 2'(out_fire);
      if (watch_in) begin
        armed_q <= 1'b1;
        ahead_q <= count_q - 2'(out_fire);
      end else if (armed_q && out_fire) begin
        if (ahead_q == '0) begin
          armed_q <= 1'b0;
          done_q  <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_in) begin
      watch_data_q <= in_data_i;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Nothing leaves that was not accepted, and the watched beat leaves in its place
      if (out_fire) begin
        sent_accepted : assert (count_q != '0);
      end
      if (out_fire && armed_q && ahead_q == '0) begin
        sent_in_order : assert (out_data == watch_data_q);
      end
      // An accepted beat is held until sent
      held : assert (out_valid == (count_q != '0));
    end
  end

  // INVARIANTS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      slice_count :
      assert (count_q == 2'(u_skid.main_valid_q) + 2'(u_skid.skid_valid_q)
              && (!u_skid.skid_valid_q || u_skid.main_valid_q));
      if (armed_q) begin
        watch_held : assert (ahead_q < count_q);
        if (ahead_q == '0) begin
          watch_in_main : assert (u_skid.main_data_q == watch_data_q);
        end else begin
          watch_in_skid : assert (u_skid.skid_data_q == watch_data_q);
        end
      end
    end
  end

  // COVERS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_behind : cover (out_fire && armed_q && ahead_q == '0 && count_q == 2'd2);
      cover_stall : cover (in_valid_i && !in_ready);
    end
  end

endmodule
