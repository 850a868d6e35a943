class tb_cfg;
  longint unsigned seed;

  // HOST MEMORY
  int unsigned read_latency = 150;
  int unsigned write_latency = 150;
  int unsigned latency_jitter = 0;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned ar_ready_percent = 100;
  int unsigned b_gap_percent = 0;
  int unsigned r_gap_percent = 0;
  bit out_of_order = 1;
  bit interleave = 1;
  bit axi_must_be_idle;                      // any request is an error while set
  tb_axi_error error_ranges[$];
  tb_axi_error slow_ranges[$];               // reads here take slow_latency instead
  int unsigned slow_latency = 3000;
  longint unsigned watch_read_low;           // set when a read of this range has returned
  longint unsigned watch_read_high;
  bit watch_read_done;

  // LINK
  int unsigned tx_ready_percent = 100;
  int unsigned rx_gap_percent = 0;

  // REGISTER PORT
  int unsigned axil_max_delay = 0;

  // RUN
  longint unsigned watchdog_cycles = 400000;

  function new(longint unsigned seed);
    this.seed = seed;
  endfunction

  function void add_error(longint unsigned low, longint unsigned size, bit [1:0] resp, bit on_read, bit on_write);
    tb_axi_error range = new();
    range.low = low;
    range.high = low + size;
    range.resp = resp;
    range.on_read = on_read;
    range.on_write = on_write;
    error_ranges.push_back(range);
  endfunction

  function bit [1:0] error_for(longint unsigned low, longint unsigned high, bit is_read);
    foreach (error_ranges[i]) begin
      if ((is_read ? error_ranges[i].on_read : error_ranges[i].on_write)
          && low < error_ranges[i].high && high > error_ranges[i].low)
        return error_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  function void add_slow(longint unsigned low, longint unsigned size);
    tb_axi_error range = new();
    range.low = low;
    range.high = low + size;
    range.on_read = 1'b1;
    slow_ranges.push_back(range);
  endfunction

  function int unsigned read_latency_for(longint unsigned low, longint unsigned high);
    foreach (slow_ranges[i])
      if (low < slow_ranges[i].high && high > slow_ranges[i].low) return slow_latency;
    return read_latency;
  endfunction

  function void watch_read(longint unsigned low, longint unsigned size);
    watch_read_low = low;
    watch_read_high = low + size;
    watch_read_done = 1'b0;
  endfunction

  function void set_backpressure(int unsigned ready_percent, int unsigned gap_percent);
    aw_ready_percent = ready_percent;
    w_ready_percent = ready_percent;
    ar_ready_percent = ready_percent;
    b_gap_percent = gap_percent;
    r_gap_percent = gap_percent;
    tx_ready_percent = ready_percent;
    rx_gap_percent = gap_percent;
  endfunction
endclass
