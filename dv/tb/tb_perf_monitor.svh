class tb_perf_monitor;
  typedef struct {
    bit [7:0] tag;
    bit [31:0] offset;
    longint unsigned cycle;
    bit clear;                               // no Data Out was queued or in flight
  } grant_t;

  longint unsigned cycle;
  bit enabled;

  // RECEIVE STREAM
  int unsigned rx_beat;
  bit [7:0] rx_type;
  bit [7:0] rx_tag;
  bit [31:0] rx_offset;
  bit [31:0] rx_count;
  longint unsigned rx_valid_cycles;
  longint unsigned rx_low_cycles;

  // TRANSMIT STREAM
  int unsigned tx_beat;
  bit [7:0] tx_type;
  bit [7:0] tx_tag;
  bit [31:0] tx_length;
  longint unsigned tx_start;
  longint unsigned dout_beats;
  longint unsigned dout_first;
  longint unsigned dout_last;
  bit dout_seen;

  // MEMORY READ LATENCY
  longint unsigned read_issued[16][$];       // AR handshake cycles by ID
  bit read_started[16];
  int unsigned memory_latency;               // fewest cycles from AR to the first R beat

  // GRANT LATENCY
  grant_t grants[$];                         // RTTs whose first Data Out has not left
  longint unsigned open_bytes;               // granted on the link, not yet sent
  int unsigned latencies[$];                 // RTTs that met an idle transmit path
  int unsigned busy_samples;

  function void clear();
    rx_valid_cycles = 0;
    rx_low_cycles = 0;
    dout_beats = 0;
    dout_seen = 1'b0;
    latencies.delete();
    busy_samples = 0;
    memory_latency = 0;
  endfunction

  // Called after sample() in the same cycle, so both use one cycle count.
  function void sample_axi(bit rst_n, mo_pkg::axi_req_t req, mo_pkg::axi_rsp_t rsp);
    if (!rst_n) begin
      foreach (read_issued[id]) read_issued[id].delete();
      read_started = '{default: 1'b0};
      return;
    end
    if (req.r_ready && rsp.r_valid) begin
      int id = int'(rsp.r.id);
      if (!read_started[id] && read_issued[id].size() > 0) begin
        int unsigned latency = int'(cycle - read_issued[id].pop_front());
        if (enabled && (memory_latency == 0 || latency < memory_latency)) memory_latency = latency;
        read_started[id] = 1'b1;
      end
      if (rsp.r.last) read_started[id] = 1'b0;
    end
    if (req.ar_valid && rsp.ar_ready) read_issued[int'(req.ar.id)].push_back(cycle);
  endfunction

  function void sample(bit rst_n, bit rx_valid, bit rx_ready, bit [63:0] rx_data, bit rx_last,
                       bit tx_valid, bit tx_ready, bit [63:0] tx_data, bit tx_last);
    if (!rst_n) begin
      rx_beat = 0;
      tx_beat = 0;
      grants.delete();
      open_bytes = 0;
      return;
    end
    cycle++;

    // Transmit first, so a Data Out that ends in this cycle no longer
    // counts as in flight for an RTT that ends in the same cycle.
    if (tx_valid && tx_ready) begin
      if (tx_beat == 0) begin
        tx_type = tx_data[7:0];
        tx_tag = tx_data[31:24];
        tx_start = cycle;
      end
      if (tx_beat == 1) tx_length = tx_data[31:0];
      if (tx_type == TypeDataOut) begin
        if (enabled) begin
          dout_beats++;
          if (!dout_seen) dout_first = cycle;
          dout_seen = 1'b1;
          dout_last = cycle;
        end
        if (tx_beat == 2) match_grant(tx_tag, tx_data[31:0], tx_start);
        if (tx_last) open_bytes = open_bytes > 64'(tx_length) ? open_bytes - 64'(tx_length) : 0;
      end
      tx_beat = tx_last ? 0 : tx_beat + 1;
    end

    if (rx_valid && enabled) begin
      rx_valid_cycles++;
      if (!rx_ready) rx_low_cycles++;
    end
    if (rx_valid && rx_ready) begin
      if (rx_beat == 0) begin
        rx_type = rx_data[7:0];
        rx_tag = rx_data[31:24];
      end
      if (rx_beat == 2) begin
        rx_offset = rx_data[31:0];
        rx_count = rx_data[63:32];
      end
      if (rx_last && rx_type == TypeRtt) begin
        grant_t grant;
        grant.tag = rx_tag;
        grant.offset = rx_offset;
        grant.cycle = cycle;
        grant.clear = open_bytes == 0;
        grants.push_back(grant);
        open_bytes += 64'(rx_count);
      end
      rx_beat = rx_last ? 0 : rx_beat + 1;
    end
  endfunction

  // The first Data Out of a grant carries the grant's tag and offset.
  local function void match_grant(bit [7:0] tag, bit [31:0] offset, longint unsigned start);
    foreach (grants[i]) begin
      if (grants[i].tag == tag && grants[i].offset == offset) begin
        if (enabled) begin
          if (grants[i].clear) latencies.push_back(int'(start - grants[i].cycle));
          else busy_samples++;
        end
        grants.delete(i);
        return;
      end
    end
  endfunction

  function int unsigned worst_latency();
    int unsigned worst = 0;
    foreach (latencies[i]) if (latencies[i] > worst) worst = latencies[i];
    return worst;
  endfunction

  function int unsigned best_latency();
    int unsigned best = latencies.size() > 0 ? latencies[0] : 0;
    foreach (latencies[i]) if (latencies[i] < best) best = latencies[i];
    return best;
  endfunction

  function real mean_latency();
    real total = 0.0;
    if (latencies.size() == 0) return 0.0;
    foreach (latencies[i]) total += real'(latencies[i]);
    return total / real'(latencies.size());
  endfunction

  function real rx_low_percent();
    return rx_valid_cycles == 0 ? 100.0 : 100.0 * real'(rx_low_cycles) / real'(rx_valid_cycles);
  endfunction

  function real dout_fill_percent();
    if (!dout_seen) return 0.0;
    return 100.0 * real'(dout_beats) / real'(dout_last - dout_first + 1);
  endfunction
endclass
