  task run_reg(string name, output bit found);
    found = 1'b1;
    case (name)
      "queue_registers": queue_registers();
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
