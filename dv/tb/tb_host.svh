// TASK MANAGEMENT AND TIMER REGISTERS
localparam bit [15:0] RegIntCause = 16'h0028;
localparam bit [15:0] RegIntMask = 16'h002C;
localparam bit [15:0] RegTick = 16'h0040;
localparam bit [15:0] RegCmdTimeout = 16'h0044;
localparam bit [15:0] RegTmTimeout = 16'h0048;
localparam bit [15:0] SlotRegs = 16'h0100;
localparam bit [15:0] SlotStride = 16'h0010;
localparam bit [15:0] SlotReq = 16'h00;
localparam bit [15:0] SlotCmdId = 16'h04;
localparam bit [15:0] SlotDoorbell = 16'h08;
localparam bit [15:0] SlotStatus = 16'h0C;
localparam int EscalationSlot = 7;

class tb_host;
  virtual tb_ctl_if vif;
  tb_axil_drv regs;
  tb_mem mem;
  tb_device device;
  tb_model model;
  tb_rng rng;
  int unsigned epoch;                        // bumped at every reset to stop old loops

  // QUEUES
  bit sq_on[MaxQueues];
  longint unsigned sq_base[MaxQueues];
  int unsigned sq_size[MaxQueues];
  int unsigned sq_tail[MaxQueues];
  longint unsigned sq_posted[MaxQueues];     // descriptors posted, without wrapping
  longint unsigned sq_freed[MaxQueues];      // slots known to be read, without wrapping
  int unsigned sq_rung[MaxQueues];           // tail last written to the doorbell
  int sq_cq[MaxQueues];
  bit cq_on[MaxQueues];
  longint unsigned cq_base[MaxQueues];
  int unsigned cq_size[MaxQueues];
  int unsigned cq_head[MaxQueues];
  bit cq_phase[MaxQueues];
  bit cq_irq[MaxQueues];
  int unsigned cq_count[MaxQueues];
  int unsigned cq_timer[MaxQueues];
  int unsigned cq_entries[MaxQueues];

  // COMMAND SHAPES
  int unsigned max_entry_bytes = 65536;      // largest scatter entry
  int unsigned odd_percent = 60;             // entries at odd byte addresses
  int unsigned slack_percent = 10;           // last entry longer than needed
  int unsigned poll_max = 40;
  int unsigned submitted;
  int unsigned next_serial = 1;
  int tm_cq;                                 // TM_CQ as last written
  realtime slot_rung_at[8];                  // doorbell write accepted

  function new(virtual tb_ctl_if vif, tb_axil_drv regs, tb_mem mem, tb_device device, tb_model model, tb_rng rng);
    this.vif = vif;
    this.regs = regs;
    this.mem = mem;
    this.device = device;
    this.model = model;
    this.rng = rng;
  endfunction

  static function bit [15:0] sq_reg(int sq, bit [15:0] offset);
    return SqRegs + 16'(sq) * QueueStride + offset;
  endfunction

  static function bit [15:0] cq_reg(int cq, bit [15:0] offset);
    return CqRegs + 16'(cq) * QueueStride + offset;
  endfunction

  static function bit [15:0] slot_reg(int slot, bit [15:0] offset);
    return SlotRegs + 16'(slot) * SlotStride + offset;
  endfunction

  // Forgets every queue and command after a reset of the engine.
  function void forget();
    epoch++;
    model.forget_live();
    mem.revoke_all();
    g_irq_allowed = '0;
    for (int q = 0; q < MaxQueues; q++) begin
      sq_on[q] = 1'b0;
      cq_on[q] = 1'b0;
    end
  endfunction

  // SETUP
  task setup_cq(int cq, int unsigned size, bit irq, int unsigned count = 1, int unsigned timer = 0);
    cq_base[cq] = mem.allocate(64'(size) * 64'(CplBytes), 16, 0);
    cq_size[cq] = size;
    cq_head[cq] = 0;
    cq_phase[cq] = 1'b1;
    cq_irq[cq] = irq;
    cq_count[cq] = count;
    cq_timer[cq] = timer;
    cq_entries[cq] = 0;
    // Stale phase bits would look like new entries.
    for (int unsigned i = 0; i < size * CplBytes; i++) mem.write8(cq_base[cq] + 64'(i), 8'h00);
    mem.allow(cq_base[cq], 64'(size) * 64'(CplBytes), -1);
    regs.write(cq_reg(cq, QBaseLo), cq_base[cq][31:0]);
    regs.write(cq_reg(cq, QBaseHi), cq_base[cq][63:32]);
    regs.write(cq_reg(cq, QSize), size);
    if (irq) g_irq_allowed[cq] = 1'b1;
    regs.write(cq_reg(cq, QCtrl), {16'(timer), 8'(count), 6'd0, irq, 1'b1});
    cq_on[cq] = 1'b1;
  endtask

  task setup_sq(int sq, int cq, int unsigned size, int unsigned weight = 1);
    sq_base[sq] = mem.allocate(64'(size) * 64'(DescBytes), 64, 0);
    sq_size[sq] = size;
    sq_tail[sq] = 0;
    sq_posted[sq] = 0;
    sq_freed[sq] = 0;
    sq_rung[sq] = 0;
    sq_cq[sq] = cq;
    regs.write(sq_reg(sq, QBaseLo), sq_base[sq][31:0]);
    regs.write(sq_reg(sq, QBaseHi), sq_base[sq][63:32]);
    regs.write(sq_reg(sq, QSize), size);
    regs.write(sq_reg(sq, QCtrl), {8'd0, 8'(weight), 3'd0, 5'(cq), 8'd0});
    regs.write(sq_reg(sq, QCtrl), {8'd0, 8'(weight), 3'd0, 5'(cq), 8'd1});
    sq_on[sq] = 1'b1;
  endtask

  task enable();
    regs.write(RegCtrl, 32'h1);
  endtask

  // COMMAND BUILDING
  function tb_cmd new_command(int sq, bit [7:0] opcode, bit [7:0] lun, int unsigned lba, int unsigned blocks,
                              bit [1:0] direction, int unsigned expected_length, int unsigned response_length);
    tb_cmd cmd = new();
    cmd.serial = next_serial++;
    cmd.sq = sq;
    cmd.cq = sq_cq[sq];
    cmd.desc = new();
    cmd.desc.kind = KindScsi;
    cmd.desc.direction = direction;
    cmd.desc.lun = lun;
    cmd.desc.command_id = 16'(cmd.serial);
    cmd.desc.expected_length = expected_length;
    cmd.desc.response_length = 16'(response_length);
    cmd.desc.opaque[0] = opcode;
    {cmd.desc.opaque[2], cmd.desc.opaque[3], cmd.desc.opaque[4], cmd.desc.opaque[5]} = lba;
    {cmd.desc.opaque[7], cmd.desc.opaque[8]} = 16'(blocks);
    // A serial in the CDB padding tells the device model which plan applies.
    {cmd.desc.opaque[15], cmd.desc.opaque[14], cmd.desc.opaque[13], cmd.desc.opaque[12]} = cmd.serial;
    cmd.desc.opaque[10] = rng.byte_value();
    cmd.desc.opaque[11] = rng.byte_value();
    if (expected_length > 0) build_scatter(cmd);
    if (response_length > 0) cmd.desc.response_address = mem.allocate(64'(response_length), 1, 15);
    return cmd;
  endfunction

  local function void build_scatter(tb_cmd cmd);
    int unsigned left = cmd.desc.expected_length;
    bit [7:0] entry_bytes[$];
    while (left > 0) begin
      int unsigned length;
      longint unsigned address;
      if (rng.chance(30)) length = 4096 * rng.range(1, max_entry_bytes / 4096 > 0 ? max_entry_bytes / 4096 : 1);
      else length = rng.range(1, max_entry_bytes);
      if (length > left) length = left;
      left -= length;
      if (left == 0 && rng.chance(slack_percent)) length += rng.range(1, 300);
      address = mem.allocate(64'(length), rng.chance(odd_percent) ? 1 : 16, rng.chance(odd_percent) ? 15 : 0);
      begin
        tb_sg_entry entry = new(address, length);
        cmd.entries.push_back(entry);
      end
    end
    cmd.desc.scatter_count = 16'(cmd.entries.size());
    cmd.desc.scatter_address = mem.allocate(64'(cmd.entries.size()) * 64'(ScatterEntryBytes), 16, 0);
    foreach (cmd.entries[e]) begin
      cmd.entries[e].encode(entry_bytes);
      mem.write_bytes(cmd.desc.scatter_address + 64'(e) * 64'(ScatterEntryBytes), entry_bytes);
    end

    // Source data of a write, gathered in transfer order
    if (cmd.desc.direction == DirWrite) begin
      int unsigned position = 0;
      foreach (cmd.entries[e]) begin
        for (int unsigned i = 0; i < cmd.entries[e].length; i++) begin
          bit [7:0] value = rng.byte_value();
          mem.write8(cmd.entries[e].address + 64'(i), value);
          if (position < cmd.desc.expected_length) cmd.write_data.push_back(value);
          position++;
        end
      end
    end
  endfunction

  function tb_cmd read10(int sq, bit [7:0] lun, int unsigned lba, int unsigned blocks, int unsigned response_length = 0);
    return new_command(sq, OpRead10, lun, lba, blocks, DirRead, blocks * device.block_bytes, response_length);
  endfunction

  function tb_cmd write10(int sq, bit [7:0] lun, int unsigned lba, int unsigned blocks, int unsigned response_length = 0);
    return new_command(sq, OpWrite10, lun, lba, blocks, DirWrite, blocks * device.block_bytes, response_length);
  endfunction

  function tb_cmd test_unit_ready(int sq, bit [7:0] lun, int unsigned response_length = 0);
    return new_command(sq, OpTestUnitReady, lun, 0, 0, DirNone, 0, response_length);
  endfunction

  function tb_cmd verify10(int sq, bit [7:0] lun, int unsigned lba, int unsigned blocks, int unsigned response_length = 0);
    return new_command(sq, OpVerify10, lun, lba, blocks, DirNone, 0, response_length);
  endfunction

  function tb_cmd query(int sq, bit [7:0] lun, bit [7:0] query_function, int unsigned response_length = 0);
    tb_cmd cmd = new_command(sq, 8'h00, lun, 0, 0, DirNone, 0, response_length);
    cmd.desc.kind = 2'd1;
    cmd.desc.query_function = query_function;
    return cmd;
  endfunction

  function tb_cmd nop_out(int sq, bit [7:0] lun, int unsigned response_length = 0);
    tb_cmd cmd = new_command(sq, 8'h00, lun, 0, 0, DirNone, 0, response_length);
    cmd.desc.kind = 2'd2;
    return cmd;
  endfunction

  // SUBMISSION
  // Waits for a free slot, places the descriptor and rings the doorbell
  // unless the caller batches doorbells.
  task submit(tb_cmd cmd, bit ring_now = 1'b1);
    bit [7:0] bytes[$];
    int sq = cmd.sq;
    int unsigned my_epoch = epoch;
    while (sq_posted[sq] - sq_freed[sq] >= 64'(sq_size[sq]) - 1) begin
      if (sq_rung[sq] != sq_tail[sq]) ring(sq);
      repeat (32) @(negedge vif.clk);
      if (epoch != my_epoch) return;
      read_sq_head(sq);
    end
    cmd.slot = int'(sq_tail[sq]);
    cmd.position = sq_posted[sq];
    if (cmd.desc.direction == DirRead) foreach (cmd.entries[e]) mem.allow(cmd.entries[e].address, 64'(cmd.entries[e].length), cmd.serial);
    mem.allow(cmd.desc.response_address, 64'(cmd.desc.response_length), cmd.serial);
    cmd.desc.encode(bytes);
    mem.write_bytes(sq_base[sq] + 64'(cmd.slot) * 64'(DescBytes), bytes);
    model.expect_command(cmd);
    device.register(cmd);
    sq_tail[sq] = (sq_tail[sq] + 1) % sq_size[sq];
    sq_posted[sq]++;
    submitted++;
    tb_log::note($sformatf("host: posted %s", cmd.describe()));
    if (ring_now) ring(sq);
  endtask

  // Turns a reported head into the lowest count it can stand for, at or
  // above the given floor. Using the lowest keeps software from reusing a
  // slot that the engine may not have read.
  function longint unsigned unwrap(int sq, int unsigned head, longint unsigned floor);
    longint unsigned size = 64'(sq_size[sq]);
    return floor + (64'(head) + size - floor % size) % size;
  endfunction

  function void note_head(int sq, int unsigned head, longint unsigned floor);
    longint unsigned count = unwrap(sq, head, floor);
    if (count <= sq_posted[sq] && count > sq_freed[sq]) sq_freed[sq] = count;
  endfunction

  // A full SQ is checked against the engine's stored head.
  task read_sq_head(int sq);
    bit [31:0] value;
    longint unsigned count;
    regs.read(sq_reg(sq, QPointer), value);
    count = unwrap(sq, value[11:0], sq_freed[sq]);
    if (value[16]) tb_log::error($sformatf("host: SQ %0d halted", sq));
    if (int'(value[11:0]) >= int'(sq_size[sq]) || count > sq_posted[sq])
      tb_log::error($sformatf("host: SQ_HEAD of SQ %0d reads %0d, beyond the tail %0d", sq, value[11:0], sq_tail[sq]));
    else
      sq_freed[sq] = count;
  endtask

  task ring(int sq);
    sq_rung[sq] = sq_tail[sq];
    regs.write(sq_reg(sq, QDoorbell), sq_tail[sq]);
  endtask

  // TASK MANAGEMENT SLOTS
  task ring_slot(int slot, bit [7:0] function_code, bit [7:0] lun, int sq = 0, bit [15:0] command_id = 16'h0);
    regs.write(slot_reg(slot, SlotReq), {11'd0, 5'(sq), lun, function_code});
    regs.write(slot_reg(slot, SlotCmdId), {16'd0, command_id});
    regs.write(slot_reg(slot, SlotDoorbell), 32'h1);
    slot_rung_at[slot] = regs.write_accepted;
    tb_log::note($sformatf("host: slot %0d rung, function 0x%02x LUN 0x%02x SQ %0d id 0x%04x", slot, function_code, lun, sq,
                           command_id));
  endtask

  // The LUN field is left different from the target's, because the request
  // must carry the target's own LUN.
  task ring_slot_for(int slot, bit [7:0] function_code, tb_cmd target);
    ring_slot(slot, function_code, target.desc.lun ^ 8'h15, target.sq, target.desc.command_id);
  endtask

  task set_tm_cq(int cq);
    regs.write(RegTmCq, cq);
    tm_cq = cq;
  endtask

  // COMPLETION
  function int unsigned consume(int cq);
    int unsigned taken = 0;
    forever begin
      bit [7:0] bytes[16];
      longint unsigned address = cq_base[cq] + 64'(cq_head[cq]) * 64'(CplBytes);
      tb_cpl entry = new();
      for (int i = 0; i < 16; i++) bytes[i] = mem.read8(address + 64'(i));
      entry.decode(bytes);
      if (entry.phase != cq_phase[cq]) break;
      if (entry.kind == 3'd1) begin
        model.check_tm_entry(cq, int'(cq_head[cq]), entry, tm_cq);
      end else if (entry.sq < MaxQueues && sq_on[entry.sq]) begin
        int sq = int'(entry.sq);
        tb_cmd cmd = model.live.exists(int'(entry.command_id)) ? model.live[int'(entry.command_id)] : null;
        if (model.check_entry(cq, int'(cq_head[cq]), entry, sq_posted[sq], sq_size[sq], sq_cq[sq]) && cmd != null)
          note_head(sq, entry.sq_head, cmd.position + 1);
      end else begin
        tb_log::error($sformatf("host: CQ %0d entry %0d names SQ %0d, which is not in use: %s", cq, cq_head[cq], entry.sq, entry.describe()));
      end
      cq_head[cq] = (cq_head[cq] + 1) % cq_size[cq];
      if (cq_head[cq] == 0) cq_phase[cq] = !cq_phase[cq];
      cq_entries[cq]++;
      taken++;
    end
    return taken;
  endfunction

  // Takes entries as they appear, by polling or on the interrupt, and frees
  // CQ space with a head doorbell. After every doorbell the CQ is scanned
  // again, because the doorbell clears the count of an entry that arrived
  // just before it.
  task serve(int cq);
    int unsigned my_epoch = epoch;
    int unsigned quiet = 0;
    int unsigned idle_scans = 0;
    while (epoch == my_epoch) begin
      int unsigned taken;
      if (cq_irq[cq]) begin
        @(negedge vif.clk);
        if (vif.irq[cq] !== 1'b1) begin
          quiet++;
          idle_scans = 0;
          if (quiet % 1024 == 0 && cq_count[cq] == 1 && pending(cq) && epoch == my_epoch) begin
            repeat (64 + 16 * cq_timer[cq]) @(negedge vif.clk);
            if (epoch == my_epoch && vif.irq[cq] !== 1'b1 && pending(cq))
              tb_log::error($sformatf("host: CQ %0d holds an entry but its interrupt stays low", cq));
          end
          continue;
        end
        quiet = 0;
      end else begin
        repeat (rng.range(1, poll_max)) @(negedge vif.clk);
        if (vif.irq[cq] !== 1'b0) tb_log::error($sformatf("host: interrupt of CQ %0d is high with IRQ_ENABLE clear", cq));
      end
      if (epoch != my_epoch) break;
      taken = consume(cq);
      if (taken > 0) begin
        idle_scans = 0;
        regs.write(cq_reg(cq, QDoorbell), cq_head[cq]);
        while (epoch == my_epoch && consume(cq) > 0) regs.write(cq_reg(cq, QDoorbell), cq_head[cq]);
      end else if (cq_irq[cq]) begin
        // A head doorbell clears the interrupt, so it cannot stay high for
        // long with nothing new in the CQ.
        idle_scans++;
        if (idle_scans == 64) tb_log::error($sformatf("host: interrupt of CQ %0d stays high with no new entry", cq));
        repeat (4) @(negedge vif.clk);
      end
    end
  endtask

  // Entries written but not yet consumed
  function int unsigned waiting(int cq);
    int unsigned count = 0;
    int unsigned index = cq_head[cq];
    bit phase = cq_phase[cq];
    while (count < cq_size[cq]) begin
      longint unsigned address = cq_base[cq] + 64'(index) * 64'(CplBytes);
      if ((mem.read8(address + 64'd3) & 8'h01) != 8'(phase)) break;
      count++;
      index = (index + 1) % cq_size[cq];
      if (index == 0) phase = !phase;
    end
    return count;
  endfunction

  function bit pending(int cq);
    longint unsigned address = cq_base[cq] + 64'(cq_head[cq]) * 64'(CplBytes);
    return (mem.read8(address + 64'd3) & 8'h01) == 8'(cq_phase[cq]);
  endfunction

  task start_service();
    for (int q = 0; q < MaxQueues; q++) begin
      if (cq_on[q]) begin
        automatic int cq = q;
        fork
          serve(cq);
        join_none
      end
    end
  endtask

  task wait_idle(longint unsigned max_cycles);
    longint unsigned cycles = 0;
    while (model.live.num() > 0) begin
      @(negedge vif.clk);
      cycles++;
      if (cycles > max_cycles) begin
        tb_log::error($sformatf("host: %0d commands still open after %0d cycles", model.live.num(), max_cycles));
        foreach (model.live[id]) tb_log::info($sformatf("  open: %s", model.live[id].describe()));
        return;
      end
    end
  endtask
endclass
