  task run_reg(string name, output bit found);
    found = 1'b1;
    case (name)
      "queue_registers": queue_registers();
      "live_field_rewrite": live_field_rewrite();
      default: found = 1'b0;
    endcase
  endtask

  // QUEUE REGISTER MODEL
  // The first index is 0 for the SQs and 1 for the CQs, the last one the
  // register offset over 4.
  localparam int QueueRegCount = 6;
  localparam int QueueCtrlIndex = 3;
  localparam int QueueDoorbellIndex = 4;
  localparam int QueuePointerIndex = 5;

  typedef int index_list_t[$];

  bit [31:0] queue_model[2][MaxQueues][QueueRegCount];

  static function bit [15:0] queue_address(int side, int q, int index);
    return side == 0 ? tb_host::sq_reg(q, 16'(4 * index)) : tb_host::cq_reg(q, 16'(4 * index));
  endfunction

  static function string queue_name(int side, int q, int index);
    string sq_names[QueueRegCount] = '{"BASE_LO", "BASE_HI", "SIZE", "CTRL", "TAIL", "HEAD"};
    string cq_names[QueueRegCount] = '{"BASE_LO", "BASE_HI", "SIZE", "CTRL", "HEAD", "TAIL"};
    return side == 0 ? $sformatf("SQ%0d_%s", q, sq_names[index]) : $sformatf("CQ%0d_%s", q, cq_names[index]);
  endfunction

  static function bit [31:0] queue_reset_value(int side, int index);
    case (index)
      2: return 32'd2;
      QueueCtrlIndex: return side == 0 ? 32'h0001_0000 : 32'h0000_0100;
      QueuePointerIndex: return side == 0 ? 32'h0 : 32'h0001_0000;
      default: return 32'h0;
    endcase
  endfunction

  static function bit [31:0] queue_field_mask(int side, int index);
    case (index)
      2: return 32'h0000_1FFF;
      QueueCtrlIndex: return side == 0 ? 32'h00FF_1F01 : 32'hFFFF_FF03;
      QueueDoorbellIndex: return 32'h0000_0FFF;
      QueuePointerIndex: return 32'h0001_0FFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  static function bit [31:0] clamp_size(bit [12:0] entries);
    if (entries < 13'd2) return 32'd2;
    if (entries > 13'd4096) return 32'd4096;
    return 32'(entries);
  endfunction

  function void reset_queue_model();
    for (int side = 0; side < 2; side++)
      for (int q = 0; q < MaxQueues; q++)
        for (int index = 0; index < QueueRegCount; index++) queue_model[side][q][index] = queue_reset_value(side, index);
  endfunction

  // Strobed bytes are merged into the stored value before the field limits
  // apply. Base, size and CQ number follow the ENABLE bit held before the
  // write, so the write that clears ENABLE still leaves them alone.
  function void model_queue_write(int side, int q, int index, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] old = queue_model[side][q][index];
    bit enabled = queue_model[side][q][QueueCtrlIndex][0];
    bit [31:0] value = old;
    for (int b = 0; b < 4; b++) if (strobe[b]) value[8*b +: 8] = data[8*b +: 8];

    case (index)
      0: if (!enabled) queue_model[side][q][0] = value & (side == 0 ? 32'hFFFF_FFC0 : 32'hFFFF_FFF0);
      1: if (!enabled) queue_model[side][q][1] = value;
      2: if (!enabled) queue_model[side][q][2] = clamp_size(value[12:0]);
      QueueCtrlIndex: begin
        value &= queue_field_mask(side, QueueCtrlIndex);
        if (side == 0) begin
          if (enabled) value[12:8] = old[12:8];
          if (value[23:16] == 8'd0) value[23:16] = 8'd1;
        end else if (value[15:8] == 8'd0) begin
          value[15:8] = 8'd1;
        end
        queue_model[side][q][QueueCtrlIndex] = value;
        if (!value[0]) begin
          queue_model[side][q][QueueDoorbellIndex] = queue_reset_value(side, QueueDoorbellIndex);
          queue_model[side][q][QueuePointerIndex] = queue_reset_value(side, QueuePointerIndex);
        end
      end
      QueueDoorbellIndex:
        if (enabled && 32'(value[11:0]) < queue_model[side][q][2]) queue_model[side][q][QueueDoorbellIndex] = 32'(value[11:0]);
      default: ;
    endcase
  endfunction

  task queue_write(int side, int q, int index, bit [31:0] data, bit [3:0] strobe = 4'hF);
    regs.write(queue_address(side, q, index), data, strobe);
    model_queue_write(side, q, index, data, strobe);
  endtask

  function index_list_t shuffled(int count);
    index_list_t order;
    for (int i = 0; i < count; i++) order.push_back(i);
    for (int i = count - 1; i > 0; i--) begin
      int j = int'(rng.range(0, i));
      int held = order[i];
      order[i] = order[j];
      order[j] = held;
    end
    return order;
  endfunction

  // Every register of every queue, in a new order each time
  task check_queue_registers(string step);
    index_list_t order = shuffled(2 * MaxQueues * QueueRegCount);
    foreach (order[i]) begin
      int side = order[i] / (MaxQueues * QueueRegCount);
      int q = order[i] / QueueRegCount % MaxQueues;
      int index = order[i] % QueueRegCount;
      regs.expect_read(queue_address(side, q, index), queue_model[side][q][index], queue_field_mask(side, index),
                       $sformatf("%s %s", queue_name(side, q, index), step));
    end
  endtask

  // Byte values that reach both size clamps and the stored-as-1 fields
  function bit [31:0] partial_data();
    bit [31:0] data;
    for (int b = 0; b < 4; b++)
      case (rng.range(0, 3))
        0: data[8*b +: 8] = 8'h00;
        1: data[8*b +: 8] = 8'h01;
        2: data[8*b +: 8] = 8'hFF;
        default: data[8*b +: 8] = rng.byte_value();
      endcase
    return data;
  endfunction

  function bit [31:0] random_word();
    bit [63:0] value = rng.next();
    return value[47:16];
  endfunction

  // Doorbell values below the stored size, so that none is logged
  task ring_every_queue();
    for (int q = 0; q < MaxQueues; q++)
      for (int side = 0; side < 2; side++)
        queue_write(side, q, QueueDoorbellIndex, rng.range(1, queue_model[side][q][2] - 1));
  endtask

  // SQ AND CQ REGISTER BLOCKS
  // Values differ between queues in every field wide enough for it, so a read
  // or a merge that takes another queue's field, or an OR of several, shows
  // as a mismatch. The engine stays disabled until the last step, and the
  // memory port must stay idle until then.
  task queue_registers();
    localparam int PartialQueues = 6;
    localparam int EnabledQueues = 4;
    localparam int TrafficQueues = 8;
    bit [3:0] strobes[8] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011, 4'b1100, 4'b0101, 4'b1010};
    bit [3:0] upper_strobes[5] = '{4'b0010, 4'b0100, 4'b1000, 4'b0110, 4'b1110};
    bit base_used[bit [25:0]];
    bit high_used[bit [31:0]];
    index_list_t cq_numbers;
    index_list_t picked[2];
    index_list_t enabled[2];
    index_list_t traffic_sqs;
    index_list_t traffic_cqs;
    index_list_t traffic_counts;
    int unsigned cq_sizes[TrafficQueues];
    int unsigned flipped;                    // CQs whose phase reads 0
    bit distinct;

    regs.max_delay = rng.range(0, 2);
    g_cfg.axi_must_be_idle = 1'b1;

    // RESET VALUES
    check_reset_values();
    reset_queue_model();
    check_queue_registers("after reset");

    // DISTINCT SETTINGS
    cq_numbers = shuffled(MaxQueues);
    for (int side = 0; side < 2; side++) begin
      index_list_t order = shuffled(MaxQueues);
      int low_size = order[0];
      int high_size = order[1];
      int no_weight = order[2];
      int no_timer = order[3];
      bit size_used[int unsigned];
      bit weight_used[int unsigned];
      bit timer_used[int unsigned];

      for (int q = 0; q < MaxQueues; q++) begin
        bit [31:0] base_low;
        bit [31:0] base_high;
        int unsigned size;
        int unsigned weight;                 // COUNT of a CQ
        int unsigned timer;
        bit [31:0] ctrl;

        do base_low = random_word(); while (base_used.exists(base_low[31:6]));
        base_used[base_low[31:6]] = 1'b1;
        do base_high = random_word(); while (high_used.exists(base_high));
        high_used[base_high] = 1'b1;

        if (q == low_size) size = rng.range(0, 1);
        else if (q == high_size) size = rng.range(4097, 8191);
        else begin
          do size = rng.range(3, 4095); while (size_used.exists(size));
          size_used[size] = 1'b1;
        end
        if (rng.chance(50)) size |= rng.range(1, 32'h7_FFFF) << 13;

        if (q == no_weight) weight = 0;
        else begin
          do weight = rng.range(2, 255); while (weight_used.exists(weight));
          weight_used[weight] = 1'b1;
        end
        if (q == no_timer) timer = 0;
        else begin
          do timer = rng.range(1, 65535); while (timer_used.exists(timer));
          timer_used[timer] = 1'b1;
        end

        ctrl = random_word();
        if (side == 0) begin
          ctrl[23:16] = 8'(weight);
          ctrl[12:8] = 5'(cq_numbers[q]);
        end else begin
          ctrl[31:16] = 16'(timer);
          ctrl[15:8] = 8'(weight);
        end
        ctrl[0] = 1'b0;

        queue_write(side, q, 0, base_low);
        queue_write(side, q, 1, base_high);
        queue_write(side, q, 2, size);
        queue_write(side, q, QueueCtrlIndex, ctrl);
      end
    end
    ring_every_queue();
    check_queue_registers("after the first writes");

    // PARTIAL WRITES
    for (int side = 0; side < 2; side++) picked[side] = shuffled(MaxQueues);
    for (int round = 0; round < 2; round++)
      for (int i = 0; i < PartialQueues; i++)
        for (int side = 0; side < 2; side++)
          for (int index = 0; index <= QueueCtrlIndex; index++) begin
            bit [31:0] data = partial_data();
            if (index == QueueCtrlIndex) data[0] = 1'b0;
            queue_write(side, picked[side][i], index, data, strobes[rng.range(0, $size(strobes) - 1)]);
          end
    check_queue_registers("after the partial writes");

    // WRITES WHILE ENABLED
    // Queues with room for distinct doorbells are enabled while CTRL.ENABLE
    // stays 0, so nothing is fetched.
    for (int side = 0; side < 2; side++) begin
      index_list_t order = shuffled(MaxQueues);
      foreach (order[i])
        if (enabled[side].size() < EnabledQueues && queue_model[side][order[i]][2] >= 16) enabled[side].push_back(order[i]);
    end
    for (int side = 0; side < 2; side++) begin
      for (int i = 0; i < enabled[side].size(); i++) begin
        bit [31:0] ctrl = random_word();
        ctrl[0] = 1'b1;
        queue_write(side, enabled[side][i], QueueCtrlIndex, ctrl);
      end
    end
    for (int q = 0; q < MaxQueues; q++)
      for (int side = 0; side < 2; side++) begin
        int unsigned value;
        bit taken;
        do begin
          value = rng.range(1, queue_model[side][q][2] - 1);
          taken = 1'b0;
          if (queue_model[side][q][QueueCtrlIndex][0])
            for (int i = 0; i < enabled[side].size(); i++)
              if (queue_model[side][enabled[side][i]][QueueDoorbellIndex] == value) taken = 1'b1;
        end while (taken);
        queue_write(side, q, QueueDoorbellIndex, value);
      end
    for (int side = 0; side < 2; side++) begin
      for (int i = 0; i < enabled[side].size(); i++) begin
        int q = enabled[side][i];
        bit [31:0] ctrl;
        int unsigned size;
        do size = rng.range(3, 4095); while (size == queue_model[side][q][2]);
        queue_write(side, q, 0, queue_model[side][q][0] ^ (random_word() | 32'h8000_0000));
        queue_write(side, q, 1, queue_model[side][q][1] ^ (random_word() | 32'h8000_0000));
        queue_write(side, q, 2, size);
        for (int index = 0; index < QueueCtrlIndex; index++)
          queue_write(side, q, index, partial_data(), strobes[rng.range(0, $size(strobes) - 1)]);
        ctrl = random_word() | 32'h1;
        if (side == 0) ctrl[12:8] = queue_model[side][q][QueueCtrlIndex][12:8] + 5'(rng.range(1, 31));
        queue_write(side, q, QueueCtrlIndex, ctrl);
        queue_write(side, q, QueueCtrlIndex, partial_data(), upper_strobes[rng.range(0, $size(upper_strobes) - 1)]);
      end
    end
    check_queue_registers("while some queues are enabled");

    // The write that disables an SQ also offers a new CQ number.
    for (int side = 0; side < 2; side++) begin
      for (int i = 0; i < enabled[side].size(); i++) begin
        int q = enabled[side][i];
        bit [31:0] ctrl = random_word() & ~32'h1;
        if (side == 0) ctrl[12:8] = queue_model[side][q][QueueCtrlIndex][12:8] + 5'(rng.range(1, 31));
        queue_write(side, q, QueueCtrlIndex, ctrl);
      end
    end
    ring_every_queue();
    check_queue_registers("after the queues were disabled");

    // UNMAPPED ADDRESSES
    // Queue numbers 32 to 63 and the offsets past the pointer register must
    // neither read back nor reach a real queue.
    for (int side = 0; side < 2; side++) begin
      index_list_t order = shuffled(MaxQueues);
      for (int i = 0; i < EnabledQueues; i++) begin
        for (int index = 0; index < 16; index++)
          regs.write(queue_address(side, MaxQueues + order[i], index), random_word(), 4'hF);
        for (int index = QueueRegCount; index < 16; index++)
          regs.write(queue_address(side, order[i + EnabledQueues], index), random_word(), 4'hF);
      end
      for (int i = 0; i < EnabledQueues; i++) begin
        for (int index = 0; index < 16; index++)
          regs.expect_read(queue_address(side, MaxQueues + order[i], index), 32'h0, 32'hFFFF_FFFF,
                           $sformatf("%s queue %0d offset 0x%02x", side == 0 ? "SQ" : "CQ", MaxQueues + order[i], 4 * index));
        for (int index = QueueRegCount; index < 16; index++)
          regs.expect_read(queue_address(side, order[i + EnabledQueues], index), 32'h0, 32'hFFFF_FFFF,
                           $sformatf("%s queue %0d offset 0x%02x", side == 0 ? "SQ" : "CQ", order[i + EnabledQueues], 4 * index));
      end
    end
    check_queue_registers("after writes to unmapped addresses");

    // POINTERS THAT DIFFER BETWEEN QUEUES
    // Each SQ takes its own number of commands and feeds its own CQ. No SQ
    // wraps, so every SQ head differs. CQ sizes are drawn until every CQ_TAIL
    // differs from the others and from its reset value, with some CQs
    // wrapped so that the phase bit differs as well.
    g_cfg.axi_must_be_idle = 1'b0;
    traffic_sqs = shuffled(MaxQueues);
    traffic_cqs = shuffled(MaxQueues);
    traffic_counts = shuffled(TrafficQueues);
    do begin
      bit tail_used[bit [16:0]];
      tail_used[17'h1_0000] = 1'b1;
      distinct = 1'b1;
      flipped = 0;
      for (int i = 0; i < TrafficQueues; i++) begin
        int unsigned commands = traffic_counts[i] + 1;
        bit [16:0] tail;
        cq_sizes[i] = rng.range(2, 12);
        tail = {(commands / cq_sizes[i]) % 2 == 0, 4'd0, 12'(commands % cq_sizes[i])};
        if (tail_used.exists(tail)) distinct = 1'b0;
        tail_used[tail] = 1'b1;
        if (!tail[16]) flipped++;
      end
    end while (!distinct || flipped == 0 || flipped == TrafficQueues);
    for (int i = 0; i < TrafficQueues; i++) begin
      int sq = traffic_sqs[i];
      int cq = traffic_cqs[i];
      int unsigned commands = traffic_counts[i] + 1;
      int unsigned weight = rng.range(1, 8);

      host.setup_cq(cq, cq_sizes[i], 1'b0, rng.range(1, 4), rng.range(0, 64));
      model_queue_write(1, cq, 0, host.cq_base[cq][31:0], 4'hF);
      model_queue_write(1, cq, 1, host.cq_base[cq][63:32], 4'hF);
      model_queue_write(1, cq, 2, host.cq_size[cq], 4'hF);
      model_queue_write(1, cq, QueueCtrlIndex, {16'(host.cq_timer[cq]), 8'(host.cq_count[cq]), 8'h01}, 4'hF);

      host.setup_sq(sq, cq, rng.range(commands + 1, 40), weight);
      model_queue_write(0, sq, 0, host.sq_base[sq][31:0], 4'hF);
      model_queue_write(0, sq, 1, host.sq_base[sq][63:32], 4'hF);
      model_queue_write(0, sq, 2, host.sq_size[sq], 4'hF);
      model_queue_write(0, sq, QueueCtrlIndex, {8'd0, 8'(weight), 3'd0, 5'(cq), 8'd0}, 4'hF);
      model_queue_write(0, sq, QueueCtrlIndex, {8'd0, 8'(weight), 3'd0, 5'(cq), 8'd1}, 4'hF);
    end
    host.enable();
    host.start_service();
    for (int i = 0; i < TrafficQueues; i++)
      for (int c = 0; c <= traffic_counts[i]; c++) host.submit(host.test_unit_ready(traffic_sqs[i], 8'(i), 0), rng.chance(50));
    for (int i = 0; i < TrafficQueues; i++) host.ring(traffic_sqs[i]);
    finish(200000);

    for (int i = 0; i < TrafficQueues; i++) begin
      int sq = traffic_sqs[i];
      int cq = traffic_cqs[i];
      queue_model[0][sq][QueueDoorbellIndex] = host.sq_rung[sq];
      queue_model[0][sq][QueuePointerIndex] = host.sq_tail[sq];
      queue_model[1][cq][QueueDoorbellIndex] = host.cq_head[cq];
      queue_model[1][cq][QueuePointerIndex] = {15'd0, host.cq_phase[cq], 4'd0, 12'(host.cq_head[cq])};
    end
    check_queue_registers("after traffic");

    for (int i = 0; i < TrafficQueues; i++) begin
      queue_write(0, traffic_sqs[i], QueueCtrlIndex, queue_model[0][traffic_sqs[i]][QueueCtrlIndex] & ~32'h1);
      queue_write(1, traffic_cqs[i], QueueCtrlIndex, queue_model[1][traffic_cqs[i]][QueueCtrlIndex] & ~32'h1);
    end
    check_queue_registers("after the traffic queues were disabled");
  endtask

  // FIELDS REWRITTEN UNDER TRAFFIC
  // Every field below may be written while it is in use. A write is taken to
  // reach the engine's decisions anywhere from its acceptance to Settle
  // cycles later, so each check allows every value in force over its window
  // widened by Settle, and fails only where no such value explains what the
  // ports show.
  localparam longint Settle = 8;
  localparam int LiveCqs = 2;                // CQs whose CQ_CTRL is rewritten
  localparam int LiveTmCq = 2;               // takes no command entries
  localparam int LiveSqs = 4;
  localparam int HeldSq = 4;
  localparam bit [7:0] HeldLun = 8'h07;
  localparam int QuerySlot = 0;
  localparam longint NoHead = -1_000_000;
  localparam longint JudgeLag = 32;          // cycles an interrupt sample waits for the writes before it to be noted

  // Ranges of the timer fields. The shortest command timeout (120 ticks of
  // 256 cycles) is far longer than any command of the traffic, and the
  // longest request timeout ends well inside it.
  localparam int unsigned TickShort = 256;
  localparam int unsigned TickLong = 600;
  localparam int unsigned CmdTimeoutShort = 120;
  localparam int unsigned CmdTimeoutLong = 180;
  localparam int unsigned TmTimeoutShort = 4;
  localparam int unsigned TmTimeoutLong = 12;
  localparam longint CmdShortest = longint'(CmdTimeoutShort) * longint'(TickShort);

  typedef struct {
    longint cycle;                           // write accepted
    longint done;                            // its response taken
    int unsigned value;
  } field_step_t;

  typedef struct {
    longint cycle;
    bit [LiveTmCq:0] level;
  } irq_sample_t;

  typedef struct {
    tb_cmd cmd;
    longint posted;                          // before the doorbell, so before allocation
    longint arrived;                         // Command at the device, so after allocation
    int tag;
    bit expired;
  } held_cmd_t;

  typedef struct {
    longint rung;
    longint arrived;
    bit timed_out;
  } query_t;

  field_step_t count_steps[LiveCqs][$];
  field_step_t timer_steps[LiveCqs][$];
  field_step_t irq_enable_steps[LiveCqs][$];
  field_step_t mask_steps[$];                // INT_MASK bit 0, since INT_CAUSE.ERROR stays set
  field_step_t tick_steps[$];
  field_step_t cmd_timeout_steps[$];
  field_step_t tm_timeout_steps[$];
  longint cq_acks[LiveCqs][$];
  field_step_t head_steps[LiveCqs][$];       // CQ_HEAD writes
  irq_sample_t irq_samples[$];
  int unsigned ack_index[LiveCqs];
  bit ack_phase[LiveCqs];
  held_cmd_t held[$];
  query_t queries[$];
  longint posted_at[int];                    // by serial
  realtime live_period;
  int unsigned tag_limit_held;
  int unsigned grant_floor;
  int unsigned grant_written;
  bit live_rewriting;
  bit live_watching;
  bit live_serving;
  bit live_logging;
  bit cause_watched;
  longint log_empty_at;
  int unsigned log_entries;
  int unsigned doorbell_logs;
  int unsigned field_writes[9];
  int unsigned irq_high_judged;
  int unsigned irq_low_judged;
  int unsigned irq_required;
  int unsigned cause_required;
  int unsigned cause_judged;
  int unsigned finished_seen;
  longint longest_command;
  longint slowest_write;
  bit [8:0] field_mask = '1;                 // fields the run rewrites
  int unsigned zero_timeout_percent = 15;    // small CMD_TIMEOUT writes that stop the timer

  function longint live_now();
    return longint'(device.now);
  endfunction

  // The cycle of the rising edge that accepted the last register write
  function longint write_cycle();
    return live_now() - longint'($floor(($realtime - regs.write_accepted) / live_period));
  endfunction

  // Called when the write returns, so the response is in the last cycle.
  function void note_step(ref field_step_t steps[$], input longint cycle, input int unsigned value);
    steps.push_back('{cycle: cycle, done: live_now(), value: value});
    if (live_now() - cycle > slowest_write) slowest_write = live_now() - cycle;
  endfunction

  // A value may be in force from the acceptance of its write until the
  // response of the next one, because the specification does not say when
  // between the two a write takes effect.
  static function bit in_force(const ref field_step_t steps[$], input int i, input longint first, input longint last);
    return steps[i].cycle <= last && (i == steps.size() - 1 || steps[i + 1].done >= first);
  endfunction

  // Lowest and highest value that may be in force at some cycle from first
  // to last, leaving out zeros when asked. Returns 0 when no value qualifies.
  static function bit field_span(const ref field_step_t steps[$], input longint first, input longint last,
                                 output int unsigned low, output int unsigned high, input bit skip_zero = 1'b0);
    bit any = 1'b0;
    low = 0;
    high = 0;
    for (int i = steps.size() - 1; i >= 0; i--) begin
      if (i < steps.size() - 1 && steps[i + 1].done < first) break;
      if (in_force(steps, i, first, last) && !(skip_zero && steps[i].value == 0)) begin
        if (!any || steps[i].value < low) low = steps[i].value;
        if (!any || steps[i].value > high) high = steps[i].value;
        any = 1'b1;
      end
    end
    return any;
  endfunction

  static function string field_text(const ref field_step_t steps[$], input longint first, input longint last);
    string text = "";
    for (int i = steps.size() - 1; i >= 0; i--) begin
      if (i < steps.size() - 1 && steps[i + 1].done < first) break;
      if (in_force(steps, i, first, last))
        text = {$sformatf("%0d@%0d-%0d", steps[i].value, steps[i].cycle, steps[i].done), text == "" ? "" : " ", text};
    end
    return text;
  endfunction

  // REWRITES
  task live_write(bit [15:0] address, bit [31:0] value);
    regs.write(address, value, 4'hF, 1'b1);
  endtask

  task rewrite_field(int field, bit wide);
    case (field)
      0, 1: begin
        int unsigned count = wide ? rng.range(6, 40) : rng.range(0, 3);
        int unsigned timer = rng.chance(15) ? 0 : (wide ^ rng.chance(30)) ? rng.range(20, 200) : rng.range(1, 4);
        bit enable = rng.chance(80);
        live_write(tb_host::cq_reg(field, QCtrl), {16'(timer), 8'(count), 6'd0, enable, 1'b1});
        note_step(count_steps[field], write_cycle(), count == 0 ? 1 : count);
        note_step(timer_steps[field], write_cycle(), timer);
        note_step(irq_enable_steps[field], write_cycle(), enable);
      end
      2: begin
        int unsigned raw = wide ? rng.range(4096, 70000) : rng.range(0, 2048);
        live_write(RegDoutSeg, raw);
        device.segment_value.push_back(effective_segment(raw));
        device.segment_from.push_back(64'(write_cycle()));
        device.segment_done.push_back(device.now);
      end
      3: begin
        grant_written = wide ? rng.range(3, 7) : rng.range(grant_floor == 1 ? 0 : grant_floor, 2);
        live_write(RegGrantLimit, grant_written);
      end
      4: live_write(RegTagLimit, wide ? rng.range(tag_limit_held + 1, 511) : rng.range(0, tag_limit_held));
      5: begin
        int unsigned raw = wide ? rng.range(400, TickLong) : rng.chance(20) ? rng.range(0, 255) : rng.range(TickShort, 300);
        live_write(RegTick, raw);
        note_step(tick_steps, write_cycle(), raw < TickShort ? TickShort : raw);
      end
      6: begin
        int unsigned value = wide ? rng.range(160, CmdTimeoutLong) : rng.chance(zero_timeout_percent) ? 0 : rng.range(CmdTimeoutShort, 130);
        live_write(RegCmdTimeout, value);
        note_step(cmd_timeout_steps, write_cycle(), value);
      end
      7: begin
        int unsigned value = wide ? rng.range(8, TmTimeoutLong) : rng.range(TmTimeoutShort, 6);
        live_write(RegTmTimeout, value);
        note_step(tm_timeout_steps, write_cycle(), value);
      end
      default: begin
        // HALT and FATAL never rise here, so only bit 0 decides.
        bit [31:0] mask = {29'd0, rng.chance(50), rng.chance(50), wide};
        if (wide && rng.chance(50)) mask[3] = 1'b1;
        live_write(RegIntMask, mask);
        note_step(mask_steps, write_cycle(), mask[0]);
      end
    endcase
    field_writes[field]++;
  endtask

  // Each burst keeps to one field, alternating small and wide values with
  // 0 to 3 idle cycles after each response, and ends with a read back.
  task rewrite_fields();
    while (live_rewriting) begin
      int field = int'(rng.range(0, 8));
      int unsigned writes = rng.range(1, 24);
      bit wide = rng.chance(50);
      if (!field_mask[field]) begin
        repeat (10) @(negedge vif.clk);
        continue;
      end
      for (int unsigned i = 0; i < writes && live_rewriting; i++) begin
        rewrite_field(field, wide);
        wide = !wide;
        repeat (rng.range(0, 3)) @(negedge vif.clk);
      end
      check_field_readback(field);
      repeat (rng.chance(30) ? rng.range(0, 20) : rng.range(50, 800)) @(negedge vif.clk);
    end
  endtask

  task check_field_readback(int field);
    case (field)
      0, 1: regs.expect_read(tb_host::cq_reg(field, QCtrl), {16'(timer_steps[field][$].value), 8'(count_steps[field][$].value), 6'd0,
                                                             irq_enable_steps[field][$].value[0], 1'b1}, 32'hFFFF_FF03, "CQ_CTRL");
      2: regs.expect_read(RegDoutSeg, device.segment_value[$], 32'h1FFFF, "DOUT_SEG");
      3: regs.expect_read(RegGrantLimit, grant_written < 1 ? 1 : grant_written > 4 ? 4 : grant_written, 32'h7, "GRANT_LIMIT");
      4: regs.expect_read(RegTagLimit, tag_limit_held, 32'h1FF, "TAG_LIMIT written while enabled");
      5: regs.expect_read(RegTick, tick_steps[$].value, 32'hFFFF, "TICK");
      6: regs.expect_read(RegCmdTimeout, cmd_timeout_steps[$].value, 32'h7FFF, "CMD_TIMEOUT");
      7: regs.expect_read(RegTmTimeout, tm_timeout_steps[$].value, 32'h7FFF, "TM_TIMEOUT");
      default: ;
    endcase
  endtask

  // COMPLETION SERVICE
  // Polls at random, sometimes long, intervals and never waits on the
  // interrupt, which the monitor below judges on its own.
  task live_serve(int cq);
    while (live_serving) begin
      int unsigned taken;
      repeat (rng.chance(60) ? rng.range(1, 30) : rng.range(100, 2500)) @(negedge vif.clk);
      taken = host.consume(cq);
      if (taken == 0) continue;
      regs.write(tb_host::cq_reg(cq, QDoorbell), host.cq_head[cq]);
      if (cq < LiveCqs) note_step(head_steps[cq], write_cycle(), host.cq_head[cq]);
      note_lifetimes();
    end
  endtask

  function void note_lifetimes();
    while (finished_seen < model.finished.size()) begin
      tb_cmd cmd = model.finished[finished_seen++];
      longint lifetime = longint'($floor(($realtime - cmd.sent_at) / live_period));
      if (cmd.desc.lun != HeldLun && cmd.times_sent > 0 && lifetime > longest_command) longest_command = lifetime;
    end
  endfunction

  // INTERRUPT MONITOR
  // Entry writes are seen when the memory model takes them, which is the
  // edge before the engine sees their response.
  function void note_acks(int cq);
    forever begin
      longint unsigned address = host.cq_base[cq] + 64'(ack_index[cq]) * 64'(CplBytes) + 64'd3;
      if ((host.mem.read8(address) & 8'h01) != 8'(ack_phase[cq])) break;
      cq_acks[cq].push_back(live_now());
      ack_index[cq] = (ack_index[cq] + 1) % host.cq_size[cq];
      if (ack_index[cq] == 0) ack_phase[cq] = !ack_phase[cq];
    end
  endfunction

  // Raised is allowed once some COUNT in force since the head write could be
  // reached by the entries that may count, or some nonzero TIMER could have
  // run out. Raised is required once the entries that surely count reach
  // every COUNT of the last Settle cycles, or every TIMER since the first
  // such entry is nonzero and the largest has run out.
  function void check_cq_irq(int cq, longint now, bit level);
    longint head = NoHead;
    longint head_done = NoHead;
    int unsigned may_count = 0;
    int unsigned sure_count = 0;
    longint first_may = -1;
    longint first_sure = -1;
    int unsigned enable_low;
    int unsigned enable_high;
    int unsigned count_low;
    int unsigned count_high;
    int unsigned timer_low;
    int unsigned timer_high;

    for (int i = head_steps[cq].size() - 1; i >= 0; i--) begin
      if (head_steps[cq][i].cycle <= now) begin
        head = head_steps[cq][i].cycle;
        head_done = head_steps[cq][i].done;
        break;
      end
    end
    if (now <= head_done + Settle) return;
    for (int i = 0; i < cq_acks[cq].size(); i++) begin
      longint ack = cq_acks[cq][i];
      if (ack > now) break;
      if (ack > head - Settle) begin
        may_count++;
        if (first_may < 0) first_may = ack;
      end
      if (ack > head_done + Settle && ack + Settle <= now) begin
        sure_count++;
        if (first_sure < 0) first_sure = ack;
      end
    end
    void'(field_span(irq_enable_steps[cq], now - Settle, now, enable_low, enable_high));

    if (level) begin
      bit may = 1'b0;
      void'(field_span(count_steps[cq], head - Settle, now, count_low, count_high));
      if (may_count > 0 && may_count >= count_low) may = 1'b1;
      if (may_count > 0 && field_span(timer_steps[cq], first_may - Settle, now, timer_low, timer_high, 1'b1)
          && now - first_may + 2 * Settle + 16 >= 16 * longint'(timer_low))
        may = 1'b1;
      irq_high_judged++;
      if (enable_low == 1 && required_high(cq, now, sure_count, first_may, first_sure)) irq_required++;
      if (enable_high == 0 || !may)
        tb_log::error($sformatf("live: irq of CQ %0d high at cycle %0d with IRQ_ENABLE %s, %0d entries that may count since the head write at %0d (first at %0d), COUNT %s, TIMER %s",
                                cq, now, field_text(irq_enable_steps[cq], now - Settle, now), may_count, head, first_may,
                                field_text(count_steps[cq], head - Settle, now), field_text(timer_steps[cq], first_may - Settle, now)));
    end else begin
      irq_low_judged++;
      if (enable_low == 1 && required_high(cq, now, sure_count, first_may, first_sure)) begin
        tb_log::error($sformatf("live: irq of CQ %0d low at cycle %0d with IRQ_ENABLE set, %0d entries that surely count since the head write at %0d (first at %0d), COUNT %s, TIMER %s",
                                cq, now, sure_count, head, first_sure, field_text(count_steps[cq], now - Settle, now),
                                field_text(timer_steps[cq], first_may - Settle, now)));
      end
    end
  endfunction

  function bit required_high(int cq, longint now, int unsigned sure_count, longint first_may, longint first_sure);
    int unsigned count_low;
    int unsigned count_high;
    int unsigned timer_low;
    int unsigned timer_high;
    if (sure_count == 0) return 1'b0;
    void'(field_span(count_steps[cq], now - Settle, now, count_low, count_high));
    if (sure_count >= count_high) return 1'b1;
    void'(field_span(timer_steps[cq], first_may - Settle, now, timer_low, timer_high));
    return timer_low > 0 && now >= first_sure + 16 * longint'(timer_high) + 16 + 2 * Settle;
  endfunction

  // The CQ named by TM_CQ has COUNT 255 and no TIMER, so its interrupt is
  // the cause interrupt alone, which follows INT_MASK bit 0.
  function void check_cause_irq(longint now, bit level);
    int unsigned low;
    int unsigned high;
    if (!cause_watched) return;
    void'(field_span(mask_steps, now - Settle, now, low, high));
    cause_judged++;
    if (low == 1) cause_required++;
    if (level ? high == 0 : low == 1)
      tb_log::error($sformatf("live: irq of TM_CQ %0d is %0d at cycle %0d with INT_CAUSE.ERROR set and INT_MASK bit 0 %s",
                              LiveTmCq, level, now, field_text(mask_steps, now - Settle, now)));
  endfunction

  // A sample is judged JudgeLag cycles late, once every write accepted
  // before it has returned and been noted.
  task watch_live_irq();
    while (live_watching) begin
      @(negedge vif.clk);
      for (int q = 0; q < LiveCqs; q++) note_acks(q);
      irq_samples.push_back('{cycle: live_now(), level: vif.irq[LiveTmCq:0]});
      while (irq_samples.size() > 0 && irq_samples[0].cycle + JudgeLag <= live_now()) begin
        irq_sample_t sample = irq_samples.pop_front();
        for (int q = 0; q < LiveCqs; q++) begin
          check_cq_irq(q, sample.cycle, sample.level[q]);
          prune_acks(q, sample.cycle);
        end
        check_cause_irq(sample.cycle, sample.level[LiveTmCq]);
      end
    end
  endtask

  // Acks long before the head write that precedes a sample no longer count.
  function void prune_acks(int cq, longint now);
    longint head = NoHead;
    for (int i = head_steps[cq].size() - 1; i >= 0; i--)
      if (head_steps[cq][i].cycle <= now) begin
        head = head_steps[cq][i].cycle;
        break;
      end
    while (cq_acks[cq].size() > 0 && cq_acks[cq][0] < head - 64) void'(cq_acks[cq].pop_front());
  endfunction

  // ERROR LOG
  // An entry was logged after the start of the last read that found the
  // log empty and before the read that pops it returns.
  task watch_live_log();
    while (live_logging) begin
      bit [31:0] value;
      longint start;
      repeat (rng.range(4, 30)) @(negedge vif.clk);
      start = live_now();
      regs.read(RegErrLog, value);
      if (!value[31]) begin
        log_empty_at = start;
        continue;
      end
      log_entries++;
      case (value[7:0])
        8'h40: begin
          doorbell_logs++;
          tb_log::check(value[15:8] == 8'h00 && !value[16], $sformatf("live: doorbell log entry 0x%08x does not name SQ 0", value));
        end
        8'h44: judge_expiry(int'(value[15:8]), log_empty_at, live_now());
        8'h42: judge_query(int'(value[15:8]), log_empty_at, live_now());
        default: tb_log::error($sformatf("live: unexpected ERR_LOG entry 0x%08x", value));
      endcase
    end
  endtask

  // COMMAND TIMEOUT
  // The command is allocated between its doorbell and its arrival at the
  // device. It may not expire before the smallest CMD_TIMEOUT of the
  // shortest ticks has passed, nor after two more of the largest ticks than
  // the largest CMD_TIMEOUT, plus the 8-cycle sweep.
  function void judge_expiry(int tag, longint logged_after, longint logged_before);
    int index = -1;
    int unsigned timeout_low;
    int unsigned timeout_high;
    int unsigned tick_low;
    int unsigned tick_high;
    longint earliest;
    longint latest;
    foreach (held[i]) if (held[i].tag == tag && !held[i].expired && held[i].arrived >= 0) index = i;
    if (index < 0) begin
      tb_dev_task task_state = device.task_of(tag);
      tb_log::error($sformatf("live: command timeout logged between %0d and %0d for tag %0d, which holds no unanswered held command (%s), CMD_TIMEOUT %s",
                              logged_after, logged_before, tag, task_state == null ? "no task" : task_state.cmd.describe(),
                              field_text(cmd_timeout_steps, logged_after - 2000, logged_before)));
      if (task_state != null)
        tb_log::info($sformatf("live: tag %0d posted at %0d, sent %0d granted %0d received %0d of %0d, open grants %0d, answer queued %0d",
                               tag, posted_at.exists(task_state.cmd.serial) ? posted_at[task_state.cmd.serial] : -1, task_state.sent,
                               task_state.granted, task_state.received, task_state.transfer, task_state.grant_end.size(),
                               task_state.answer_queued));
      return;
    end
    held[index].expired = 1'b1;
    void'(field_span(cmd_timeout_steps, held[index].posted - Settle, logged_before, timeout_low, timeout_high, 1'b1));
    void'(field_span(tick_steps, held[index].posted - Settle, logged_before, tick_low, tick_high));
    earliest = held[index].posted + longint'(timeout_low) * longint'(tick_low);
    latest = timer_stopped(held[index].posted, logged_before) ? logged_before
             : held[index].arrived + longint'(timeout_high + 2) * longint'(tick_high) + 8 + Settle;
    tb_log::check(logged_before >= earliest && logged_after <= latest,
                  $sformatf("live: tag %0d posted at %0d and allocated by %0d expired between %0d and %0d, window %0d to %0d (CMD_TIMEOUT %0d to %0d, TICK %0d to %0d)",
                            tag, held[index].posted, held[index].arrived, logged_after, logged_before, earliest, latest,
                            timeout_low, timeout_high, tick_low, tick_high));
  endfunction

  // A spell of CMD_TIMEOUT 0 leaves the latest expiry open, because the
  // specification times a command only while the field is nonzero.
  function bit timer_stopped(longint first, longint last);
    int unsigned low;
    int unsigned high;
    void'(field_span(cmd_timeout_steps, first - Settle, last, low, high));
    return low == 0;
  endfunction

  function longint expiry_deadline(int index);
    int unsigned timeout_low;
    int unsigned timeout_high;
    int unsigned tick_low;
    int unsigned tick_high;
    void'(field_span(cmd_timeout_steps, held[index].posted - Settle, live_now(), timeout_low, timeout_high));
    void'(field_span(tick_steps, held[index].posted - Settle, live_now(), tick_low, tick_high));
    return held[index].arrived + longint'(timeout_high + 2) * longint'(tick_high) + 8 + Settle + 64;
  endfunction

  // REQUEST TIMEOUT
  // A Query Task of a held command that the device never answers. It is
  // handed over after its doorbell and before it reaches the device.
  function void judge_query(int slot, longint logged_after, longint logged_before);
    int unsigned timeout_low;
    int unsigned timeout_high;
    int unsigned tick_low;
    int unsigned tick_high;
    longint earliest;
    longint latest;
    if (slot != QuerySlot || queries.size() == 0 || queries[$].timed_out || queries[$].arrived < 0) begin
      tb_log::error($sformatf("live: request timeout logged for slot %0d with no request of it open", slot));
      return;
    end
    queries[$].timed_out = 1'b1;
    void'(field_span(tm_timeout_steps, queries[$].rung - Settle, logged_before, timeout_low, timeout_high));
    void'(field_span(tick_steps, queries[$].rung - Settle, logged_before, tick_low, tick_high));
    earliest = queries[$].rung + longint'(timeout_low) * longint'(tick_low);
    latest = queries[$].arrived + longint'(timeout_high + 2) * longint'(tick_high) + Settle;
    tb_log::check(logged_before >= earliest && logged_after <= latest,
                  $sformatf("live: Query Task rung at %0d and sent by %0d timed out between %0d and %0d, window %0d to %0d (TM_TIMEOUT %0d to %0d, TICK %0d to %0d)",
                            queries[$].rung, queries[$].arrived, logged_after, logged_before, earliest, latest,
                            timeout_low, timeout_high, tick_low, tick_high));
  endfunction

  // HELD COMMANDS
  // Each waits at the device until it expires and slot 7 aborts it. A
  // Query Task of the fresh ones times out on slot 0 meanwhile.
  task run_held(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      tb_cmd cmd = host.test_unit_ready(HeldSq, HeldLun, 32);
      tb_dev_task task_state;
      held_cmd_t item;
      repeat (rng.range(500, 12000)) @(negedge vif.clk);
      cmd.expected_error = 8'h44;
      void'(model.expect_tm_for(EscalationSlot, TmFunctionAbortTask, cmd));
      item.cmd = cmd;
      item.posted = live_now();
      item.arrived = -1;
      item.tag = -1;
      held.push_back(item);
      host.submit(cmd);
      wait_task(cmd, task_state);
      held[$].arrived = live_now();
      held[$].tag = int'(task_state.tag);
      if (queries.size() == 0 || queries[$].timed_out) run_query(cmd);
    end
  endtask

  task run_query(tb_cmd target);
    int unsigned sent = device.tm_count(QuerySlot);
    query_t item;
    int unsigned waited = 0;
    bit [31:0] status;
    item.arrived = -1;
    do begin
      regs.read(tb_host::slot_reg(QuerySlot, SlotStatus), status);
      if (status[0]) repeat (50) @(negedge vif.clk);
    end while (status[0]);
    void'(model.expect_tm_for(QuerySlot, TmFunctionQueryTask, target, ResponseTimedOut));
    host.ring_slot_for(QuerySlot, TmFunctionQueryTask, target);
    item.rung = write_cycle();
    queries.push_back(item);
    while (device.tm_count(QuerySlot) == sent && waited < 2000) begin
      @(negedge vif.clk);
      waited++;
    end
    tb_log::check(device.tm_count(QuerySlot) > sent, $sformatf("live: Query Task of %s not on the link %0d cycles after its doorbell",
                                                                 target.describe(), waited));
    if (device.tm_count(QuerySlot) > sent) queries[$].arrived = longint'(device.last_tm(QuerySlot).arrival);
  endtask

  // TRAFFIC
  task live_traffic(int sq, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      tb_cmd cmd;
      int unsigned pick = rng.range(0, 99);
      int unsigned blocks = rng.range(1, 2);
      bit [7:0] lun = 8'(rng.range(0, 3));
      int unsigned response_length = rng.chance(50) ? rng.range(1, 64) : 0;
      if (pick < 35) cmd = host.read10(sq, lun, take_lba(blocks), blocks, response_length);
      else if (pick < 75) cmd = host.write10(sq, lun, take_lba(blocks), blocks, response_length);
      else if (pick < 88) cmd = host.test_unit_ready(sq, lun, response_length);
      else cmd = host.verify10(sq, lun, take_lba(blocks), blocks, response_length);
      pick = rng.range(0, 99);
      if (pick < 4) begin
        cmd.plan = PlanCheck;
        cmd.partial_bytes = rng.range(0, cmd.desc.expected_length);
      end else if (pick < 8) cmd.plan = PlanBusy;
      posted_at[cmd.serial] = live_now();
      host.submit(cmd, rng.chance(60) || i == count - 1);
      if (rng.chance(30)) repeat (rng.range(1, 300)) @(negedge vif.clk);
    end
    host.ring(sq);
  endtask

  task live_field_rewrite();
    localparam int unsigned PerQueue = 60;
    localparam int unsigned HeldCount = 4;
    realtime edge_time;
    bit [31:0] value;
    int unsigned busy = 0;
    longint started;

    g_cfg.watchdog_cycles = 3_000_000;
    void'($value$plusargs("FIELDS=%h", field_mask));
    void'($value$plusargs("ZERO_TIMEOUT=%d", zero_timeout_percent));
    g_cfg.set_backpressure(85, 10);
    device.model = model;
    device.grant_sizes = '{4096, 8192, 2048, 6000};
    device.first_delay_max = 100;
    device.din_segment = 4096;
    device.held_luns[int'(HeldLun)] = 1'b1;
    device.tm_policy[QuerySlot] = TmAnswerNever;
    @(posedge vif.clk);
    edge_time = $realtime;
    @(posedge vif.clk);
    live_period = $realtime - edge_time;
    started = live_now();

    // SETUP
    check_reset_values();
    tag_limit_held = rng.range(10, 14);
    grant_floor = rng.range(1, 2);
    set_limits(tag_limit_held, 8192, 4);
    device.grant_limit = grant_floor;
    device.segment_value.push_back(8192);
    device.segment_from.push_back(0);
    device.segment_done.push_back(0);
    for (int q = 0; q < LiveCqs; q++) begin
      host.setup_cq(q, rng.range(16, 32), 1'b1, 1, 0);
      note_step(count_steps[q], write_cycle(), 1);
      note_step(timer_steps[q], write_cycle(), 0);
      note_step(irq_enable_steps[q], write_cycle(), 1);
      ack_index[q] = 0;
      ack_phase[q] = 1'b1;
    end
    host.setup_cq(LiveTmCq, 64, 1'b1, 255, 0);
    host.set_tm_cq(LiveTmCq);
    for (int q = 0; q < LiveSqs; q++) host.setup_sq(q, q % LiveCqs, rng.range(8, 16), rng.range(1, 4));
    host.setup_sq(HeldSq, 1, 8);
    regs.write(RegTick, TickShort);
    note_step(tick_steps, write_cycle(), TickShort);
    regs.write(RegCmdTimeout, CmdTimeoutShort);
    note_step(cmd_timeout_steps, write_cycle(), CmdTimeoutShort);
    regs.write(RegTmTimeout, TmTimeoutShort);
    note_step(tm_timeout_steps, write_cycle(), TmTimeoutShort);
    note_step(mask_steps, write_cycle(), 0);
    host.enable();

    // A doorbell past the size of SQ 0 is logged, which sets INT_CAUSE.ERROR
    // for the rest of the run.
    regs.write(tb_host::sq_reg(0, QDoorbell), host.sq_size[0] + 1);
    do regs.read(RegIntCause, value); while (!value[0] && busy++ < 100);
    tb_log::check(value[0], $sformatf("live: INT_CAUSE reads 0x%08x after a doorbell past the queue size", value));
    cause_watched = value[0];

    // RUN
    live_rewriting = 1'b1;
    live_watching = 1'b1;
    live_serving = 1'b1;
    live_logging = 1'b1;
    log_empty_at = live_now();
    fork
      watch_live_irq();
      watch_live_log();
      rewrite_fields();
    join_none
    for (int q = 0; q <= LiveTmCq; q++) begin
      automatic int cq = q;
      fork
        live_serve(cq);
      join_none
    end
    submitters = LiveSqs + 1;
    for (int q = 0; q < LiveSqs; q++) begin
      automatic int sq = q;
      fork
        begin
          live_traffic(sq, PerQueue);
          submitters--;
        end
      join_none
    end
    fork
      begin
        run_held(HeldCount);
        submitters--;
      end
    join_none
    while (submitters > 0) @(negedge vif.clk);

    // Every held command expires and every request times out.
    forever begin
      bit open = 1'b0;
      bit overdue = 1'b0;
      repeat (64) @(negedge vif.clk);
      foreach (held[i]) if (!held[i].expired) begin
        open = 1'b1;
        if (live_now() > expiry_deadline(i) + 100 && !timer_stopped(held[i].posted, live_now())) overdue = 1'b1;
      end
      if (queries.size() > 0 && !queries[$].timed_out) open = 1'b1;
      if (!open || overdue) break;
      if (live_now() - started > 2_500_000) break;
    end
    foreach (held[i])
      tb_log::check(held[i].expired || timer_stopped(held[i].posted, live_now()), $sformatf("live: %s, allocated by %0d, never expired (deadline %0d, now %0d)",
                                               held[i].cmd.describe(), held[i].arrived, expiry_deadline(i), live_now()));
    foreach (queries[i]) tb_log::check(queries[i].timed_out, $sformatf("live: Query Task rung at %0d never timed out", queries[i].rung));
    live_rewriting = 1'b0;
    repeat (1000) @(negedge vif.clk);
    while (model.tm_open() > 0 && live_now() - started < 2_700_000) @(negedge vif.clk);
    host.wait_idle(200000);
    repeat (200) @(negedge vif.clk);
    live_logging = 1'b0;
    repeat (100) @(negedge vif.clk);
    do begin
      regs.read(RegErrLog, value);
      if (value[31]) tb_log::error($sformatf("live: ERR_LOG entry 0x%08x left after the run", value));
    end while (value[31]);
    expected_log_errors = log_entries;
    regs.expect_read(RegErrLost, 32'h0, 32'hFFFF_FFFF, "ERR_LOST");
    finish(200000);
    live_serving = 1'b0;
    live_watching = 1'b0;

    // Each check above must have had something to judge.
    tb_log::check(doorbell_logs == 1, $sformatf("live: %0d doorbell errors logged, expected 1", doorbell_logs));
    tb_log::check(held.size() == HeldCount && queries.size() > 0, $sformatf("live: %0d held commands and %0d requests", held.size(), queries.size()));
    tb_log::check(irq_required > 100 && irq_low_judged > 1000 && cause_required > 1000 && cause_judged > cause_required + 1000,
                  $sformatf("live: interrupt samples judged %0d high (%0d of them required), %0d low, %0d of the cause (%0d required high)",
                            irq_high_judged, irq_required, irq_low_judged, cause_judged, cause_required));
    tb_log::check(device.segment_checks > 100, $sformatf("live: only %0d Data Out segments judged", device.segment_checks));
    foreach (field_writes[f]) tb_log::check(field_writes[f] > 3, $sformatf("live: field %0d written only %0d times", f, field_writes[f]));
    tb_log::check(longest_command < CmdShortest, $sformatf("live: a command of the traffic took %0d cycles, past the shortest command timeout of %0d",
                                                           longest_command, CmdShortest));
    tb_log::info($sformatf("live_field_rewrite: %0d cycles, writes per field %p, tag limit %0d, grant floor %0d, %0d segments judged, interrupt samples %0d high (%0d required) %0d low, %0d cause (%0d required high), %0d held commands expired, %0d requests timed out, longest command %0d cycles, slowest write %0d cycles",
                           live_now() - started, field_writes, tag_limit_held, grant_floor, device.segment_checks, irq_high_judged,
                           irq_required, irq_low_judged, cause_judged, cause_required, held.size(), queries.size(), longest_command, slowest_write));
  endtask
