class tb_perf_monitor;
  typedef struct {
    bit [7:0] tag;
    bit [31:0] offset;
    longint unsigned cycle;
    bit clear;                               // no Data Out was queued or in flight
    longint unsigned host_address;           // first host byte of the grant, 0 if unknown
    longint unsigned read_serial;            // Data Out read that fetches that byte, 0 before its AR
    longint unsigned ar_cycle;
    longint unsigned r_cycle;                // first R beat of that read, 0 before it
  } grant_t;

  typedef struct {
    longint unsigned serial;
    longint unsigned cycle;
  } read_t;

  typedef struct {
    longint unsigned address;
    int unsigned beats;
    longint unsigned cycle;
    longint unsigned done_cycle;             // last R beat or the B, 0 while open
  } access_t;

  typedef struct {
    bit [7:0] kind;
    bit [7:0] tag;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    int unsigned beats;
  } packet_t;

  longint unsigned cycle;
  bit enabled;

  // RECEIVE STREAM
  int unsigned rx_beat;
  bit [7:0] rx_type;
  bit [7:0] rx_tag;
  bit [31:0] rx_offset;
  bit [31:0] rx_count;
  longint unsigned rx_first;
  longint unsigned rx_valid_cycles;
  longint unsigned rx_low_cycles;
  bit log_rx;                                // keep every packet and every stalled cycle
  packet_t rx_packets[$];
  longint unsigned rx_stalls[$];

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
  bit log_tx;                                // keep every transmitted packet
  longint unsigned watch_low;                // first AW into this range is timed
  longint unsigned watch_high;
  longint unsigned watch_aw_cycle;
  packet_t tx_packets[$];

  // MEMORY READ LATENCY
  read_t read_issued[16][$];                 // AR handshakes by ID, oldest first
  bit read_started[16];
  longint unsigned read_serial;
  int unsigned memory_latency;               // fewest cycles from AR to the first R beat

  // READS OUTSTANDING
  localparam int unsigned ReadLimit = 16;
  int unsigned reads_open;
  int unsigned most_reads_open;
  longint unsigned cycles_at_read_limit;
  longint unsigned ar_offered_at_limit;      // AR valid held by the engine with 16 open
  int unsigned ar_past_limit;                // AR handshakes with 16 already open
  longint unsigned open_read_address[16][$]; // by ID, oldest first
  longint unsigned limit_snapshot[$];        // addresses open when the most were first reached
  localparam int unsigned RefillWindow = 16;
  longint unsigned limit_release_cycle;      // last beat that took the count from 16 to 15, 0 after the next AR
  int unsigned refills_at_limit;             // ARs within RefillWindow cycles of such a beat
  int unsigned shortest_refill;

  // READ BURSTS
  int unsigned open_read_beats[16][$];       // ARLEN + 1 of each open read, by ID
  int unsigned read_beat_index[16];          // beats already taken of the oldest read of the ID
  longint unsigned ar_beats;
  longint unsigned r_beats;
  longint unsigned bursts_completed;
  int unsigned burst_errors;
  string first_burst_error;
  bit log_ar;
  longint unsigned ar_log[$];

  // EVERY AR AND AW WITH ITS COMPLETION
  bit log_axi;
  access_t ar_trace[$];
  access_t aw_trace[$];
  local int ar_pending[16][$];               // trace index by ID, oldest first
  local int aw_pending[16][$];

  // GRANT LATENCY
  grant_t grants[$];                         // RTTs whose first Data Out has not left
  longint unsigned open_bytes;               // granted on the link, not yet sent
  int unsigned latencies[$];                 // RTTs that met an idle transmit path
  int unsigned engine_latencies[$];          // the same RTTs without the memory's own time
  int unsigned ar_delays[$];                 // RTT to the AR of its Data Out read
  int unsigned header_delays[$];             // first R beat of that read to the Data Out header
  int unsigned busy_samples;

  // PACKETS TAKEN FROM THE TRANSMIT STREAM
  bit take_queries;
  tb_upiu query_requests[$];
  tb_cmd stream_write;                       // its Data Out is checked here, not stored by the device
  int unsigned stream_segment;
  longint unsigned stream_write_packets;

  // DATA WRITES TAKEN FROM THE MEMORY MODEL
  tb_cmd stream_read;                        // its data is checked here, not stored in host memory
  local longint unsigned stream_low;
  local longint unsigned stream_high;
  local longint unsigned stream_start[$];    // transfer position of each entry
  bit stream_landed[];
  longint unsigned stream_bytes;
  longint unsigned stream_rewrites;
  longint unsigned stream_mismatches;

  function void clear();
    rx_valid_cycles = 0;
    rx_low_cycles = 0;
    rx_packets.delete();
    rx_stalls.delete();
    dout_beats = 0;
    dout_seen = 1'b0;
    latencies.delete();
    engine_latencies.delete();
    ar_delays.delete();
    header_delays.delete();
    busy_samples = 0;
    memory_latency = 0;
  endfunction

  // Called after sample() in the same cycle, so both use one cycle count.
  function void sample_axi(bit rst_n, mo_pkg::axi_req_t req, mo_pkg::axi_rsp_t rsp);
    if (!rst_n) begin
      foreach (read_issued[id]) read_issued[id].delete();
      foreach (open_read_address[id]) open_read_address[id].delete();
      foreach (open_read_beats[id]) open_read_beats[id].delete();
      read_beat_index = '{default: 0};
      read_started = '{default: 1'b0};
      reads_open = 0;
      limit_release_cycle = 0;
      foreach (ar_pending[id]) ar_pending[id].delete();
      foreach (aw_pending[id]) aw_pending[id].delete();
      return;
    end
    count_reads(req, rsp);
    if (log_axi) trace_axi(req, rsp);
    if (req.aw_valid && rsp.aw_ready && watch_aw_cycle == 0 && req.aw.addr + 64'd256 > watch_low && req.aw.addr < watch_high)
      watch_aw_cycle = cycle;
    if (req.r_ready && rsp.r_valid) begin
      int id = int'(rsp.r.id);
      if (!read_started[id] && read_issued[id].size() > 0) begin
        read_t read = read_issued[id].pop_front();
        int unsigned latency = int'(cycle - read.cycle);
        if (enabled && (memory_latency == 0 || latency < memory_latency)) memory_latency = latency;
        foreach (grants[i]) if (grants[i].read_serial == read.serial && grants[i].r_cycle == 0) grants[i].r_cycle = cycle;
        read_started[id] = 1'b1;
      end
      if (rsp.r.last) read_started[id] = 1'b0;
    end
    if (req.ar_valid && rsp.ar_ready) begin
      read_t read;
      longint unsigned low = 64'(req.ar.addr) & ~64'hF;
      longint unsigned high = low + (64'(req.ar.len) + 64'd1) * 64'd16;
      read.serial = ++read_serial;
      read.cycle = cycle;
      read_issued[int'(req.ar.id)].push_back(read);
      foreach (grants[i]) begin
        if (grants[i].read_serial == 0 && grants[i].host_address != 0
            && grants[i].host_address >= low && grants[i].host_address < high) begin
          grants[i].read_serial = read.serial;
          grants[i].ar_cycle = cycle;
        end
      end
    end
  endfunction

  local function void trace_axi(mo_pkg::axi_req_t req, mo_pkg::axi_rsp_t rsp);
    if (rsp.r_valid && req.r_ready && rsp.r.last && ar_pending[int'(rsp.r.id)].size() > 0)
      ar_trace[ar_pending[int'(rsp.r.id)].pop_front()].done_cycle = cycle;
    if (rsp.b_valid && req.b_ready && aw_pending[int'(rsp.b.id)].size() > 0)
      aw_trace[aw_pending[int'(rsp.b.id)].pop_front()].done_cycle = cycle;
    if (req.ar_valid && rsp.ar_ready) begin
      ar_trace.push_back('{address: 64'(req.ar.addr), beats: int'(req.ar.len) + 1, cycle: cycle, done_cycle: 0});
      ar_pending[int'(req.ar.id)].push_back(ar_trace.size() - 1);
    end
    if (req.aw_valid && rsp.aw_ready) begin
      aw_trace.push_back('{address: 64'(req.aw.addr), beats: int'(req.aw.len) + 1, cycle: cycle, done_cycle: 0});
      aw_pending[int'(req.aw.id)].push_back(aw_trace.size() - 1);
    end
  endfunction

  // The check uses the count before this cycle's last R beat, as the memory
  // model does.
  local function void count_reads(mo_pkg::axi_req_t req, mo_pkg::axi_rsp_t rsp);
    if (reads_open == ReadLimit) begin
      cycles_at_read_limit++;
      if (req.ar_valid) ar_offered_at_limit++;
    end
    if (req.ar_valid && rsp.ar_ready) begin
      if (reads_open >= ReadLimit) ar_past_limit++;
      if (limit_release_cycle != 0) begin
        int unsigned gap = int'(cycle - limit_release_cycle);
        if (gap <= RefillWindow) begin
          refills_at_limit++;
          if (shortest_refill == 0 || gap < shortest_refill) shortest_refill = gap;
        end
        limit_release_cycle = 0;
      end
      reads_open++;
      ar_beats += 64'(req.ar.len) + 64'd1;
      open_read_beats[int'(req.ar.id)].push_back(int'(req.ar.len) + 1);
      open_read_address[int'(req.ar.id)].push_back(64'(req.ar.addr));
      if (log_ar) ar_log.push_back(64'(req.ar.addr));
      if (reads_open > most_reads_open) begin
        most_reads_open = reads_open;
        limit_snapshot.delete();
        foreach (open_read_address[id])
          for (int i = 0; i < open_read_address[id].size(); i++) limit_snapshot.push_back(open_read_address[id][i]);
      end
    end
    if (rsp.r_valid && req.r_ready) check_read_beat(rsp.r);
  endfunction

  // Each R beat belongs to the oldest open read of its ID, carries that
  // read's bytes and sets RLAST on exactly its ARLEN + 1st beat.
  local function void check_read_beat(mo_pkg::axi_r_t r);
    int id = int'(r.id);
    int unsigned beats;
    longint unsigned address;
    bit [127:0] expected;
    r_beats++;
    if (open_read_beats[id].size() == 0) begin
      burst_error($sformatf("R beat of ID %0d with no read of that ID open", id));
      return;
    end
    beats = open_read_beats[id][0];
    address = (open_read_address[id][0] & ~64'hF) + 64'(read_beat_index[id]) * 64'd16;
    for (int lane = 0; lane < 16; lane++) expected[8*lane +: 8] = g_mem.read8(address + 64'(lane));
    if (r.resp == 2'b00 && r.data !== expected)
      burst_error($sformatf("R beat %0d of the read at 0x%0h on ID %0d carries 0x%032h, memory holds 0x%032h at 0x%0h",
                            read_beat_index[id], open_read_address[id][0], id, r.data, expected, address));
    read_beat_index[id]++;
    if (r.last !== (read_beat_index[id] == beats))
      burst_error($sformatf("RLAST %0d on beat %0d of %0d of the read at 0x%0h on ID %0d", r.last, read_beat_index[id], beats,
                            open_read_address[id][0], id));
    if (!r.last && read_beat_index[id] < beats) return;

    // The read closes at RLAST, or at its last beat when RLAST is missing.
    if (reads_open == ReadLimit) limit_release_cycle = cycle;
    reads_open--;
    bursts_completed++;
    read_beat_index[id] = 0;
    void'(open_read_address[id].pop_front());
    void'(open_read_beats[id].pop_front());
  endfunction

  local function void burst_error(string text);
    if (burst_errors == 0) first_burst_error = text;
    burst_errors++;
  endfunction

  function int unsigned reads_still_open();
    int unsigned count = 0;
    foreach (open_read_beats[id]) count += open_read_beats[id].size();
    return count;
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
      if (log_tx && tx_beat == 0) tx_packets.push_back('{kind: tx_data[7:0], tag: tx_data[31:24], first_cycle: cycle,
                                                         last_cycle: 0, beats: 0});
      if (log_tx && tx_packets.size() > 0) begin
        tx_packets[$].beats++;
        if (tx_last) tx_packets[$].last_cycle = cycle;
      end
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
      if (!rx_ready) begin
        rx_low_cycles++;
        if (log_rx) rx_stalls.push_back(cycle);
      end
    end
    if (rx_valid && rx_ready) begin
      if (rx_beat == 0) begin
        rx_type = rx_data[7:0];
        rx_tag = rx_data[31:24];
        rx_first = cycle;
      end
      if (rx_beat == 2) begin
        rx_offset = rx_data[31:0];
        rx_count = rx_data[63:32];
      end
      if (rx_last && log_rx) rx_packets.push_back('{rx_type, rx_tag, rx_first, cycle, rx_beat + 1});
      if (rx_last && rx_type == TypeRtt) begin
        grant_t grant;
        grant.tag = rx_tag;
        grant.offset = rx_offset;
        grant.cycle = cycle;
        grant.clear = open_bytes == 0;
        grant.host_address = grant_address(rx_tag, rx_offset);
        grant.read_serial = 0;
        grant.ar_cycle = 0;
        grant.r_cycle = 0;
        grants.push_back(grant);
        open_bytes += 64'(rx_count);
      end
      rx_beat = rx_last ? 0 : rx_beat + 1;
    end
  endfunction

  local function longint unsigned grant_address(bit [7:0] tag, bit [31:0] offset);
    if (g_device == null || !g_device.live.exists(int'(tag))) return 0;
    return g_device.live[int'(tag)].cmd.address_of(offset);
  endfunction

  // The first Data Out of a grant carries the grant's tag and offset. The
  // engine's own part runs from the RTT to the AR of the read that fetches
  // the grant's first byte, and from that read's first R beat to the header.
  local function void match_grant(bit [7:0] tag, bit [31:0] offset, longint unsigned start);
    foreach (grants[i]) begin
      if (grants[i].tag == tag && grants[i].offset == offset) begin
        if (enabled) begin
          if (grants[i].clear) begin
            latencies.push_back(int'(start - grants[i].cycle));
            if (grants[i].r_cycle != 0 && grants[i].r_cycle <= start) begin
              ar_delays.push_back(int'(grants[i].ar_cycle - grants[i].cycle));
              header_delays.push_back(int'(start - grants[i].r_cycle));
              engine_latencies.push_back(ar_delays[$] + header_delays[$]);
            end
          end else begin
            busy_samples++;
          end
        end
        grants.delete(i);
        return;
      end
    end
  endfunction

  // RESULTS
  static function int unsigned most(const ref int unsigned values[$]);
    int unsigned worst = 0;
    foreach (values[i]) if (values[i] > worst) worst = values[i];
    return worst;
  endfunction

  function int unsigned worst_latency();
    return most(latencies);
  endfunction

  function int unsigned worst_engine_latency();
    return most(engine_latencies);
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

  // Stalled receive cycles after the given cycle, up to and including the last one
  function int unsigned stalls_between(longint unsigned after, longint unsigned last);
    int unsigned count = 0;
    foreach (rx_stalls[i]) if (rx_stalls[i] > after && rx_stalls[i] <= last) count++;
    return count;
  endfunction

  // TRANSMIT TAP
  // Returns 1 when the packet is handled here and must not reach the device model.
  function bit take_packet(tb_upiu packet);
    if (take_queries && packet.kind() == TypeQueryRequest) begin
      query_requests.push_back(packet);
      return 1'b1;
    end
    if (stream_write != null && packet.kind() == TypeDataOut && g_device.live.exists(int'(packet.tag()))
        && g_device.live[int'(packet.tag())].cmd == stream_write) begin
      check_stream_data_out(g_device.live[int'(packet.tag())], packet);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // The same rules as the device model applies to Data Out, without keeping
  // the data, because a 32 MiB transfer would not fit its storage.
  local function void check_stream_data_out(tb_dev_task task_state, tb_upiu packet);
    int unsigned offset = packet.word2();
    int unsigned length = packet.segment_length();
    int unsigned grant_left;
    int unsigned wrong = 0;
    stream_write_packets++;
    if (task_state.grant_end.size() == 0 || offset != task_state.received) begin
      tb_log::error($sformatf("stream: Data Out tag %0d offset %0d, expected %0d with %0d grants open",
                              packet.tag(), offset, task_state.received, task_state.grant_end.size()));
      return;
    end
    grant_left = task_state.grant_end[0] - offset;
    tb_log::check(length == (grant_left < stream_segment ? grant_left : stream_segment) && packet.data_bytes() == length,
                  $sformatf("stream: Data Out tag %0d offset %0d declares %0d and carries %0d bytes, grant has %0d left",
                            packet.tag(), offset, length, packet.data_bytes(), grant_left));
    if (length > grant_left) return;
    for (int unsigned i = 0; i < length; i++)
      if (packet.data(int'(i)) != stream_write.write_data[offset + i]) wrong++;
    tb_log::check(wrong == 0, $sformatf("stream: Data Out tag %0d offset %0d has %0d wrong bytes", packet.tag(), offset, wrong));
    task_state.received += length;
    stream_write.data_out_bytes = task_state.received;
    if (task_state.received == task_state.grant_end[0]) void'(task_state.grant_end.pop_front());
  endfunction

  // MEMORY TAP
  // The entries of the watched read must lie in rising address order.
  function void watch_read(tb_cmd cmd);
    longint unsigned position = 0;
    stream_read = cmd;
    stream_start.delete();
    foreach (cmd.entries[e]) begin
      stream_start.push_back(position);
      position += 64'(cmd.entries[e].length);
    end
    stream_low = cmd.entries[0].address;
    stream_high = cmd.entries[cmd.entries.size() - 1].address + 64'(cmd.entries[cmd.entries.size() - 1].length);
    stream_landed = new[position];
    stream_bytes = 0;
    stream_rewrites = 0;
    stream_mismatches = 0;
  endfunction

  local function int entry_of(longint unsigned address);
    int low = 0;
    int high = stream_read.entries.size() - 1;
    while (low < high) begin
      int middle = (low + high + 1) / 2;
      if (stream_read.entries[middle].address <= address) low = middle;
      else high = middle - 1;
    end
    if (address < stream_read.entries[low].address
        || address >= stream_read.entries[low].address + 64'(stream_read.entries[low].length)) return -1;
    return low;
  endfunction

  function bit covers_write(longint unsigned address);
    if (stream_read == null || address < stream_low || address >= stream_high) return 1'b0;
    return entry_of(address) >= 0;
  endfunction

  // Called when the memory model applies a write, in place of storing it
  function bit take_write(longint unsigned address, bit [7:0] value);
    int entry;
    longint unsigned position;
    if (!covers_write(address)) return 1'b0;
    entry = entry_of(address);
    position = stream_start[entry] + (address - stream_read.entries[entry].address);
    if (position >= 64'(stream_read.read_data.size()) || value != stream_read.read_data[position]) begin
      if (stream_mismatches == 0)
        tb_log::error($sformatf("stream: read byte %0d at 0x%0h written as 0x%02x, expected 0x%02x", position, address, value,
                                position < 64'(stream_read.read_data.size()) ? stream_read.read_data[position] : 8'h00));
      stream_mismatches++;
    end
    if (stream_landed[position]) stream_rewrites++;
    else stream_bytes++;
    stream_landed[position] = 1'b1;
    return 1'b1;
  endfunction
endclass
