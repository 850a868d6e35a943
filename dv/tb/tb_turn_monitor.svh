class tb_turn_monitor;
  typedef struct {
    int unsigned weight;                     // as stored, so 0 is kept as 1
    longint unsigned offered;                // last cycle before the write was offered
    longint unsigned answered;               // write response, 0 while in flight
  } weight_write_t;

  // The fetcher may pick a queue some reads before its first read leaves,
  // so a turn's weights are taken from the first read of the turn before
  // or from this many reads back, whichever is earlier.
  localparam int Lookback = 16;
  localparam longint unsigned Slack = 2;     // cycles an old weight may outlive the response

  virtual tb_ctl_if vif;
  tb_perf_monitor ports;
  tb_host host;
  int queues[$];
  weight_write_t writes[MaxQueues][$];
  int unsigned fetched[MaxQueues];
  int unsigned longest[MaxQueues];           // longest turn while another SQ had work
  int unsigned checked;                      // reads made while another SQ had work
  int unsigned rewrites;
  int unsigned errors;
  local longint unsigned read_cycles[$];
  local int next_trace;
  local int last = -1;
  local int unsigned run;
  local int turn_first;                      // index of the turn's first read
  local longint unsigned turn_from;
  local bit turn_failed;
  local bit stopped;

  function new(virtual tb_ctl_if vif, tb_perf_monitor ports, tb_host host);
    this.vif = vif;
    this.ports = ports;
    this.host = host;
    next_trace = ports.ar_trace.size();
  endfunction

  static function int unsigned stored(int unsigned weight);
    return weight == 0 ? 1 : weight;
  endfunction

  // The weight of setup_sq counts as in force from the start.
  function void add_queue(int q, int unsigned weight);
    queues.push_back(q);
    writes[q].delete();
    writes[q].push_back('{weight: stored(weight), offered: 0, answered: ports.cycle});
    fetched[q] = 0;
    longest[q] = 0;
  endfunction

  function bit has_work(int q);
    return 64'(fetched[q]) < host.sq_posted[q];
  endfunction

  function int unsigned busy_queues();
    int unsigned count = 0;
    foreach (queues[i]) if (has_work(queues[i])) count++;
    return count;
  endfunction

  // SQ_CTRL with ENABLE set and the queue's own CQ
  task rewrite(tb_axil_drv regs, int q, int unsigned weight, bit now);
    int index;
    writes[q].push_back('{weight: stored(weight), offered: ports.cycle, answered: 0});
    index = writes[q].size() - 1;
    regs.write(tb_host::sq_reg(q, QCtrl), {8'd0, 8'(weight), 3'd0, 5'(host.sq_cq[q]), 8'd1}, 4'hF, now);
    writes[q][index].answered = ports.cycle;
    rewrites++;
  endtask

  // A weight may be in force from the cycle before its write is offered
  // until Slack cycles after the next write's response.
  function int unsigned largest_weight(int q, longint unsigned from, longint unsigned to, output string values);
    int unsigned largest = 0;
    bit seen[int unsigned];
    for (int i = writes[q].size() - 1; i >= 0; i--) begin
      if (i + 1 < writes[q].size() && writes[q][i + 1].answered != 0 && writes[q][i + 1].answered + Slack < from) break;
      if (writes[q][i].offered > to) continue;
      seen[writes[q][i].weight] = 1'b1;
      if (writes[q][i].weight > largest) largest = writes[q][i].weight;
    end
    values = "";
    foreach (seen[weight]) values = values == "" ? $sformatf("%0d", weight) : $sformatf("%s, %0d", values, weight);
    return largest;
  endfunction

  function int queue_of(longint unsigned address);
    foreach (queues[i]) begin
      int q = queues[i];
      if (address >= host.sq_base[q] && address < host.sq_base[q] + 64'(host.sq_size[q]) * 64'(DescBytes)) return q;
    end
    return -1;
  endfunction

  function void update();
    while (next_trace < ports.ar_trace.size()) begin
      int q = queue_of(ports.ar_trace[next_trace].address);
      if (q >= 0) note_read(q, ports.ar_trace[next_trace].cycle);
      next_trace++;
    end
  endfunction

  // Work of the other queues is judged before this read is counted.
  // Descriptor reads leave in the order the fetcher chose them.
  local function void note_read(int q, longint unsigned cycle);
    bit others = 1'b0;
    int unsigned largest;
    string values;
    foreach (queues[i]) if (queues[i] != q && has_work(queues[i])) others = 1'b1;
    if (q != last) begin
      int from = read_cycles.size() - Lookback;
      if (turn_first < from) from = turn_first;
      turn_from = from > 0 ? read_cycles[from] : 0;
      turn_first = read_cycles.size();
      run = 0;
      turn_failed = 1'b0;
    end
    read_cycles.push_back(cycle);
    last = q;
    fetched[q]++;
    if (!others) return;

    run++;
    checked++;
    if (run > longest[q]) longest[q] = run;
    largest = largest_weight(q, turn_from, cycle, values);
    if (run > largest && !turn_failed) begin
      turn_failed = 1'b1;
      errors++;
      tb_log::error($sformatf("turns: a turn of SQ %0d reached %0d descriptor reads (descriptor %0d of the SQ) at cycle %0d while another SQ had work, largest WEIGHT in force from cycle %0d is %0d (weights %s)",
                              q, run, fetched[q], cycle, turn_from, largest, values));
    end
  endfunction

  task watch();
    while (!stopped) begin
      @(negedge vif.clk);
      update();
    end
  endtask

  function void stop();
    update();
    stopped = 1'b1;
  endfunction
endclass
