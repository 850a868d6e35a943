module tb_link_source (
  input  logic        clk_i,
  input  logic        rst_ni,
  output logic [63:0] data_o,
  output logic [7:0]  keep_o,
  output logic        last_o,
  output logic        valid_o,
  input  logic        ready_i,
  input  logic        run_i,
  output logic        run_o
);
  import tb_top_pkg::*;

  tb_rng rng;
  tb_upiu packet;
  int unsigned beat;
  longint unsigned cycle;

  // STATISTICS
  longint unsigned valid_cycles;
  longint unsigned stalled_cycles;

  function automatic int unsigned beats(tb_upiu upiu);
    return (upiu.bytes.size() + 7) / 8;
  endfunction

  // A reset of the engine, or the link model playing its own, ends the open
  // packet and drops its remaining beats. A packet with no beat taken is kept
  // and offered whole later.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      data_o <= '0;
      keep_o <= '0;
      last_o <= 1'b0;
      run_o <= 1'b0;
      packet = null;
      if (g_device != null) g_device.reset();
    end else begin
      bit quiet;
      cycle++;
      if (rng == null) rng = new(g_cfg.seed, 31);
      if ($isunknown(ready_i)) tb_log::error("link rx: ready is unknown");

      if (valid_o) begin
        valid_cycles++;
        if (!ready_i) stalled_cycles++;
      end
      if (valid_o && ready_i) begin
        beat++;
        if (beat == beats(packet)) begin
          g_device.packet_sent(packet);
          packet = null;
        end
      end

      if ((run_i !== 1'b1 || !run_o) && packet != null && beat > 0) begin
        if (g_link_run != null) g_link_run.rx_cut(packet, beat, run_i !== 1'b1);
        g_device.packet_dropped(packet);
        packet = null;
      end
      quiet = run_i !== 1'b1 || (g_link_run != null && g_link_run.stop);

      g_device.tick(cycle);
      if (packet == null && g_device.out_q.size() > 0) begin
        packet = g_device.out_q.pop_front();
        beat = 0;
      end
      if (g_link_run != null) g_link_run.rx_packet = packet;

      if (!(valid_o && !ready_i)) begin
        if (packet != null && !quiet && !(g_link_run != null && g_link_run.hold_new && beat == 0)
            && !rng.chance(g_cfg.rx_gap_percent)) begin
          int unsigned total;
          int unsigned tail;
          logic [63:0] data;
          total = beats(packet);
          tail = packet.bytes.size() % 8;
          data = '0;
          for (int i = 0; i < 8; i++) data[8*i +: 8] = packet.get8(int'(beat) * 8 + i);
          data_o <= data;
          keep_o <= (beat + 1 == total && tail != 0) ? 8'((16'h1 << tail) - 16'h1) : 8'hFF;
          last_o <= beat + 1 == total;
          valid_o <= 1'b1;
        end else begin
          valid_o <= 1'b0;
        end
      end else if (run_i !== 1'b1 || (g_link_run != null && g_link_run.low)) begin
        valid_o <= 1'b0;
      end
      run_o <= !(g_link_run != null && g_link_run.low);
    end
  end
endmodule
