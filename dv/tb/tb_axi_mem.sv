module tb_axi_mem (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  mo_pkg::axi_req_t  req_i,
  output mo_pkg::axi_rsp_t  rsp_o
);
  import tb_top_pkg::*;

  localparam int unsigned MaxReads = 16;
  localparam int unsigned MaxWrites = 16;
  localparam int unsigned MaxBeats = 16;

  tb_rng rng;
  tb_axi_burst write_q[$];                   // address taken, data still due
  tb_axi_burst response_q[$];                // data taken, response due
  tb_axi_burst read_q[$];
  tb_axi_burst b_burst;
  tb_axi_burst r_burst;
  int unsigned writes_open;
  int unsigned reads_open;
  longint unsigned cycle;

  mo_pkg::axi_req_t held;
  bit aw_held;
  bit w_held;
  bit ar_held;

  // STATISTICS
  longint unsigned read_beats;
  longint unsigned write_beats;

  function automatic bit crosses_4k(longint unsigned address, int unsigned beats);
    longint unsigned last = (address & ~64'hF) + 64'(beats) * 64'd16 - 64'd1;
    return (address >> 12) != (last >> 12);
  endfunction

  function automatic void check_address(string channel, mo_pkg::axi_ax_t ax);
    int unsigned beats = int'(ax.len) + 1;
    if (ax.burst != 2'b01) tb_log::error($sformatf("axi: %s burst type %0d, expected INCR", channel, ax.burst));
    if (ax.size != 3'd4) tb_log::error($sformatf("axi: %s size %0d, expected 16-byte beats", channel, ax.size));
    if (beats > MaxBeats) tb_log::error($sformatf("axi: %s of %0d beats at 0x%0h is longer than 256 bytes", channel, beats, ax.addr));
    if (crosses_4k(ax.addr, beats)) tb_log::error($sformatf("axi: %s at 0x%0h of %0d beats crosses 4 KiB", channel, ax.addr, beats));
    if (g_cfg.axi_must_be_idle) tb_log::error($sformatf("axi: %s at 0x%0h while the engine must be idle", channel, ax.addr));
  endfunction

  // A burst shorter than 256 bytes that ends on a 4 KiB boundary inside a
  // scatter entry, with the transfer going on past it
  function automatic void note_split(mo_pkg::axi_ax_t ax);
    int unsigned beats = int'(ax.len) + 1;
    longint unsigned next = (64'(ax.addr) & ~64'hF) + 64'(beats) * 64'd16;
    if (beats < MaxBeats && next[11:0] == 12'h0 && g_device != null && g_device.inside_transfer(next))
      cover_event(CovBurstSplit4k);
  endfunction

  function automatic tb_axi_burst new_burst(mo_pkg::axi_ax_t ax);
    tb_axi_burst burst = new();
    burst.id = ax.id;
    burst.address = ax.addr;
    burst.beats = int'(ax.len) + 1;
    burst.beat = 0;
    return burst;
  endfunction

  function automatic int unsigned latency(int unsigned base);
    return base + rng.range(0, g_cfg.latency_jitter);
  endfunction

  // One write data beat for the oldest burst still owed data
  function automatic void take_w(mo_pkg::axi_w_t w);
    tb_axi_burst burst = write_q[0];
    longint unsigned beat_address = burst.aligned() + 64'(burst.beat) * 64'd16;
    bit is_last = burst.beat + 1 == burst.beats;
    write_beats++;
    if (w.last != is_last)
      tb_log::error($sformatf("axi: w_last %0d on beat %0d of %0d at 0x%0h", w.last, burst.beat, burst.beats, burst.address));
    for (int lane = 0; lane < 16; lane++) begin
      longint unsigned address = beat_address + 64'(lane);
      if (!w.strb[lane]) continue;
      if (address < burst.address) begin
        tb_log::error($sformatf("axi: strobe on lane %0d below the start address 0x%0h", lane, burst.address));
        continue;
      end
      if (!(g_perf_monitor != null && g_perf_monitor.covers_write(address)) && !g_mem.writable(address)) begin
        tb_log::error($sformatf("axi: write to 0x%0h, which no command or queue owns", address));
        continue;
      end
      burst.write_address.push_back(address);
      burst.write_value.push_back(w.data[8*lane +: 8]);
    end
    burst.beat++;
    if (burst.beat == burst.beats) begin
      void'(write_q.pop_front());
      burst.resp = g_cfg.error_for(burst.address, burst.last_byte() + 1, 1'b0);
      burst.ready_cycle = cycle + longint'(latency(g_cfg.write_latency));
      response_q.push_back(burst);
    end
  endfunction

  // Responses of one ID leave in order, different IDs in any order.
  function automatic int pick(ref tb_axi_burst queue[$], input bit any_order);
    int candidates[$];
    foreach (queue[i]) begin
      bit older_same_id = 1'b0;
      for (int j = 0; j < i; j++) if (queue[j].id == queue[i].id) older_same_id = 1'b1;
      if (!older_same_id && queue[i].ready_cycle <= cycle) candidates.push_back(i);
      if (!any_order) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size() - 1)];
  endfunction

  function automatic bit [127:0] beat_data(tb_axi_burst burst);
    bit [127:0] data;
    longint unsigned beat_address = burst.aligned() + 64'(burst.beat) * 64'd16;
    for (int lane = 0; lane < 16; lane++) data[8*lane +: 8] = g_mem.read8(beat_address + 64'(lane));
    return data;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      write_q.delete();
      response_q.delete();
      read_q.delete();
      b_burst = null;
      r_burst = null;
      writes_open = 0;
      reads_open = 0;
      aw_held = 1'b0;
      w_held = 1'b0;
      ar_held = 1'b0;
    end else begin
      cycle++;
      if (rng == null) rng = new(g_cfg.seed, 11);

      // Valid and payload must hold until ready
      if ($isunknown({req_i.aw_valid, req_i.w_valid, req_i.ar_valid, req_i.b_ready, req_i.r_ready}))
        tb_log::error("axi: unknown valid or ready from the engine");
      if (aw_held && (!req_i.aw_valid || req_i.aw != held.aw)) tb_log::error("axi: AW changed while waiting for aw_ready");
      if (w_held && (!req_i.w_valid || req_i.w != held.w)) tb_log::error("axi: W changed while waiting for w_ready");
      if (ar_held && (!req_i.ar_valid || req_i.ar != held.ar)) tb_log::error("axi: AR changed while waiting for ar_ready");
      // Held high by the engine, checked while a response can be due
      if (writes_open > 0 && !req_i.b_ready) tb_log::error("axi: b_ready low with writes outstanding");
      if (reads_open > 0 && !req_i.r_ready) tb_log::error("axi: r_ready low with reads outstanding");

      // Handshakes on the present outputs
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        check_address("AW", req_i.aw);
        note_split(req_i.aw);
        if (writes_open >= MaxWrites) tb_log::error($sformatf("axi: write accepted with %0d already outstanding", writes_open));
        writes_open++;
        write_q.push_back(new_burst(req_i.aw));
      end
      if (req_i.w_valid && rsp_o.w_ready) take_w(req_i.w);
      if (rsp_o.b_valid && req_i.b_ready) begin
        writes_open--;
        b_burst = null;
      end
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        tb_axi_burst burst;
        burst = new_burst(req_i.ar);
        check_address("AR", req_i.ar);
        note_split(req_i.ar);
        if (reads_open >= MaxReads) tb_log::error($sformatf("axi: read accepted with %0d already outstanding", reads_open));
        reads_open++;
        burst.resp = g_cfg.error_for(burst.aligned(), burst.last_byte() + 1, 1'b1);
        burst.ready_cycle = cycle + longint'(latency(g_cfg.read_latency_for(burst.aligned(), burst.last_byte() + 1)));
        read_q.push_back(burst);
      end
      if (rsp_o.r_valid && req_i.r_ready) begin
        read_beats++;
        r_burst.beat++;
        if (r_burst.beat == r_burst.beats) begin
          if (r_burst.aligned() < g_cfg.watch_read_high && r_burst.last_byte() >= g_cfg.watch_read_low) g_cfg.watch_read_done = 1'b1;
          foreach (read_q[i]) if (read_q[i] == r_burst) begin
            read_q.delete(i);
            break;
          end
          reads_open--;
        end
        r_burst = null;
      end

      aw_held = req_i.aw_valid && !rsp_o.aw_ready;
      w_held = req_i.w_valid && !rsp_o.w_ready;
      ar_held = req_i.ar_valid && !rsp_o.ar_ready;
      held = req_i;

      // Next outputs
      rsp_o.aw_ready <= rng.chance(g_cfg.aw_ready_percent);
      rsp_o.ar_ready <= rng.chance(g_cfg.ar_ready_percent);
      rsp_o.w_ready <= write_q.size() > 0 && rng.chance(g_cfg.w_ready_percent);

      // Memory takes the data when the response is issued.
      if (b_burst == null && !rng.chance(g_cfg.b_gap_percent)) begin
        int index;
        index = pick(response_q, g_cfg.out_of_order);
        if (index >= 0) begin
          b_burst = response_q[index];
          response_q.delete(index);
          if (b_burst.resp == 2'b00)
            foreach (b_burst.write_address[i])
              if (g_perf_monitor == null || !g_perf_monitor.take_write(b_burst.write_address[i], b_burst.write_value[i]))
                g_mem.write8(b_burst.write_address[i], b_burst.write_value[i]);
          rsp_o.b.id <= b_burst.id;
          rsp_o.b.resp <= b_burst.resp;
        end
      end
      rsp_o.b_valid <= b_burst != null;

      // A beat already offered stays until taken.
      if (r_burst == null && !rng.chance(g_cfg.r_gap_percent)) begin
        int index;
        index = -1;
        if (!g_cfg.interleave) foreach (read_q[i]) if (read_q[i].beat > 0) index = i;
        if (index < 0) index = pick(read_q, g_cfg.out_of_order);
        if (index >= 0) begin
          r_burst = read_q[index];
          rsp_o.r.id <= r_burst.id;
          rsp_o.r.data <= beat_data(r_burst);
          rsp_o.r.resp <= r_burst.resp;
          rsp_o.r.last <= r_burst.beat + 1 == r_burst.beats;
        end
      end
      rsp_o.r_valid <= r_burst != null;
    end
  end
endmodule
