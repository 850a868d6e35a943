module tb_link_sink (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [63:0] data_i,
  input  logic [7:0]  keep_i,
  input  logic        last_i,
  input  logic        valid_i,
  output logic        ready_o,
  input  logic        run_i,
  output logic        run_o
);
  import tb_top_pkg::*;

  tb_rng rng;
  tb_upiu packet;
  bit held;
  logic [63:0] held_data;
  logic [7:0] held_keep;
  logic held_last;
  bit quiet_last;
  longint unsigned packets;

  function automatic int unsigned keep_bytes(logic [7:0] keep);
    for (int i = 0; i <= 8; i++) if (keep == 8'((16'h1 << i) - 16'h1)) return i;
    return 9;
  endfunction

  function automatic void finish_packet();
    int unsigned length = packet.bytes.size();
    packets++;
    if (length < HeaderBytes) begin
      g_device.host_packet_cut(packet, "shorter than a header");
    end else if (length < HeaderBytes + packet.segment_length()) begin
      g_device.host_packet_cut(packet, $sformatf("shorter than the %0d data bytes its header declares", packet.segment_length()));
    end else if (length != HeaderBytes + packet.segment_length()) begin
      tb_log::error($sformatf("link tx: packet of %0d bytes, header declares %0d data bytes: %s",
                              length, packet.segment_length(), packet.describe()));
    end else if (g_perf_monitor == null || !g_perf_monitor.take_packet(packet)) begin
      g_device.host_packet(packet);
    end
    packet = new();
    packet.bytes.delete();
  endfunction

  // The open packet ends when the engine is in reset or the link model plays
  // its own reset. The engine may withdraw its beat while its registered copy
  // of the run input is low, which is one cycle longer.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_o <= 1'b0;
      run_o <= 1'b0;
      held = 1'b0;
      quiet_last = 1'b1;
      packet = new();
      packet.bytes.delete();
    end else begin
      if (rng == null) rng = new(g_cfg.seed, 21);
      if ($isunknown(valid_i)) tb_log::error("link tx: valid is unknown");
      if (run_i !== 1'b1 || !run_o || quiet_last) held = 1'b0;
      quiet_last = run_i !== 1'b1 || !run_o;
      if (quiet_last) begin
        if (packet.bytes.size() > 0) begin
          if (g_link_run != null) g_link_run.tx_cut(packet, run_i !== 1'b1);
          packet = new();
          packet.bytes.delete();
        end
      end
      if (held && (valid_i !== 1'b1 || data_i !== held_data || keep_i !== held_keep || last_i !== held_last))
        tb_log::error("link tx: valid dropped or beat changed while ready was low");

      if (valid_i && ready_o && last_i === 1'b1 && keep_i === 8'h00) begin
        g_device.host_packet_cut(packet, "ended by a cut beat");
        packets++;
        packet = new();
        packet.bytes.delete();
      end else if (valid_i && ready_o) begin
        int unsigned count;
        count = keep_bytes(keep_i);
        if ($isunknown({keep_i, last_i})) tb_log::error("link tx: keep or last unknown on a beat");
        if (!last_i && keep_i != 8'hFF) tb_log::error($sformatf("link tx: keep 0x%02x on a beat that is not last", keep_i));
        if (count == 0 || count > 8) tb_log::error($sformatf("link tx: keep 0x%02x is not a run of low bytes", keep_i));
        for (int i = 0; i < int'(count) && i < 8; i++) packet.bytes.push_back(data_i[8*i +: 8]);
        if (last_i) finish_packet();
      end

      held = valid_i && !ready_o;
      held_data = data_i;
      held_keep = keep_i;
      held_last = last_i;
      ready_o <= rng.chance(g_cfg.tx_ready_percent) && run_i === 1'b1
                 && !(g_link_run != null && (g_link_run.stop || g_link_run.hold_new && packet.bytes.size() == 0));
      run_o <= !(g_link_run != null && g_link_run.low);
    end
  end
endmodule
