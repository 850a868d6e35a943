// ENGINE RESPONSE VALUES OF TASK MANAGEMENT
localparam bit [7:0] ResponseAborted = 8'h81;
localparam bit [7:0] ResponseDeviceLost = 8'h82;
localparam bit [7:0] ResponseNotFound = 8'h84;
localparam bit [7:0] ResponseTimedOut = 8'h85;
localparam bit [7:0] ResponseInvalid = 8'h86;

class tb_tm_expect;
  int slot;
  bit [7:0] function_code;
  int sq;
  bit [15:0] command_id;
  int response = -1;                         // negative: the device's answer decides
  bit seen;
  tb_dev_tm request;
  tb_cmd target;                             // set when the request may also end as not found
  realtime rung_at;
  int result = -1;                           // response byte the entry was checked against

  function string describe();
    return $sformatf("TM entry slot %0d function 0x%02x SQ %0d id 0x%04x", slot, function_code, sq, command_id);
  endfunction
endclass

class tb_model;
  tb_mem mem;
  tb_cmd live[int];                          // by command identifier
  tb_cmd finished[$];
  int unsigned completions;
  bit [7:0] engine_answer[int];              // by serial, commands answered by the engine itself
  tb_tm_expect tm_expected[$];

  function new(tb_mem mem);
    this.mem = mem;
  endfunction

  function void expect_command(tb_cmd cmd);
    int id = int'(cmd.desc.command_id);
    if (live.exists(id)) tb_log::error($sformatf("model: command identifier 0x%04x posted twice", id));
    live[id] = cmd;
  endfunction

  // Commands in flight at a reset never complete.
  function void forget_live();
    foreach (live[id]) mem.revoke(live[id].serial);
    live.delete();
  endfunction

  // ANSWERS FROM THE ENGINE
  // A successful abort or reset answers a scoped tag only if the device has
  // not answered it first, and the device model stops the tasks it aborts.
  function void expect_engine_answer(tb_cmd cmd, bit [7:0] response);
    engine_answer[cmd.serial] = response;
    cmd.any_transfer = 1'b1;
  endfunction

  function void device_aborted(tb_cmd cmd);
    expect_engine_answer(cmd, ResponseAborted);
    // An RTT that reaches the engine after the walk is dropped with 0x18.
    if (cmd.desc.direction == DirWrite && cmd.allowed_errors.size() == 0) cmd.allowed_errors = '{cmd.expected_error, 8'h18};
  endfunction

  function bit engine_answered(tb_cmd cmd);
    return engine_answer.exists(cmd.serial);
  endfunction

  // LINK RESETS
  // A receive packet that the run input ends is cut short (0x15) and a
  // transmit packet is counted as sent. The first error of a command wins.
  static function void note_error(tb_cmd cmd, bit [7:0] code);
    if (cmd.expected_error == 8'h00) cmd.expected_error = code;
  endfunction

  // The device never gets the cut bytes, and the command records no error.
  function void data_out_cut(tb_cmd cmd, int unsigned length);
    cmd.expected_transfer -= length;
  endfunction

  // Bytes past the beats carried keep their old values, and the expected
  // offset moves by the declared length once a data beat was carried.
  // Returns 0 when the offset stays, so the caller sends those bytes again.
  function bit data_in_cut(tb_cmd cmd, tb_upiu packet, int unsigned beats);
    int unsigned offset = packet.word2();
    int unsigned length = packet.segment_length();
    int unsigned carried = cut_data_bytes(packet, beats);
    note_error(cmd, 8'h15);
    if (beats <= HeaderBytes / 8) return 1'b0;
    for (int unsigned i = carried; i < length; i++) cmd.read_data[offset + i] = tb_mem::background(cmd.address_of(offset + i));
    return 1'b1;
  endfunction

  // The answer does not answer its command.
  function void answer_cut(tb_cmd cmd);
    note_error(cmd, 8'h15);
  endfunction

  // Response buffer after an answer cut short, as far as its declared length
  // reaches: the bytes carried, then zeros
  function void cut_answer_image(tb_cmd cmd, tb_upiu packet, int unsigned beats, output bit [7:0] image[$]);
    int unsigned declared = HeaderBytes + packet.segment_length();
    image.delete();
    for (int unsigned i = 0; i < cmd.desc.response_length && i < declared; i++)
      image.push_back(i < 8 * beats ? packet.bytes[i] : 8'h00);
  endfunction

  static function int unsigned cut_data_bytes(tb_upiu packet, int unsigned beats);
    int unsigned carried = beats > HeaderBytes / 8 ? 8 * (beats - HeaderBytes / 8) : 0;
    return carried < packet.segment_length() ? carried : packet.segment_length();
  endfunction

  // EXPECTED ENTRY
  function void predict(tb_cmd cmd, output bit [7:0] status, output bit [7:0] response,
                        output bit [7:0] flags, output bit [31:0] residual);
    status = 8'h00;
    response = 8'h00;
    flags = 8'h00;
    residual = 32'h0;
    if (engine_answer.exists(cmd.serial)) begin
      response = engine_answer[cmd.serial];
    end else if (cmd.unsent()) begin
      response = ResponseNotSent;
    end else if (cmd.answer == null) begin
      tb_log::error($sformatf("model: completion for %s, which the device never answered", cmd.describe()));
    end else if (cmd.answer.kind() == TypeReject) begin
      response = ResponseRejected;
    end else begin
      status = cmd.answer.status();
      response = cmd.answer.response();
      flags = cmd.answer.flags();
      residual = cmd.answer.word1();
    end
  endfunction

  // Checks one completion entry against the command it names. Counted
  // without wrapping, the SQ head lies between one past the command's slot
  // and the tail. Once the queue has gone a whole lap past the command any
  // head fits, so only the range of the field is checked then.
  function bit check_entry(int cq, int index, tb_cpl entry, longint unsigned posted, int unsigned sq_size, int sq_cq);
    tb_cmd cmd;
    bit [7:0] status;
    bit [7:0] response;
    bit [7:0] flags;
    bit [31:0] residual;
    longint unsigned span;
    longint unsigned head_distance;
    bit head_ok;
    string where = $sformatf("CQ %0d entry %0d (%s)", cq, index, entry.describe());

    completions++;
    if (!live.exists(int'(entry.command_id))) begin
      tb_log::error($sformatf("model: %s names no command in flight", where));
      return 1'b0;
    end
    cmd = live[int'(entry.command_id)];
    live.delete(int'(entry.command_id));
    where = {where, " for ", cmd.describe()};

    tb_log::check(entry.kind == 3'd0, $sformatf("model: %s kind %0d, expected 0", where, entry.kind));
    tb_log::check(int'(entry.sq) == cmd.sq, $sformatf("model: %s SQ %0d, expected %0d", where, entry.sq, cmd.sq));
    tb_log::check(sq_cq == cq, $sformatf("model: %s arrived on CQ %0d, its SQ feeds CQ %0d", where, cq, sq_cq));
    span = posted - cmd.position - 1;
    head_distance = 64'((int'(entry.sq_head) - int'(cmd.position % 64'(sq_size)) - 1 + 2 * int'(sq_size)) % int'(sq_size));
    head_ok = int'(entry.sq_head) < int'(sq_size) && (span >= 64'(sq_size) - 1 || head_distance <= span);
    tb_log::check(head_ok, $sformatf("model: %s SQ head %0d not within slot %0d + 1 and the tail, %0d slots on", where, entry.sq_head, cmd.slot, span));

    predict(cmd, status, response, flags, residual);
    tb_log::check(entry.status == status, $sformatf("model: %s status 0x%02x, expected 0x%02x", where, entry.status, status));
    tb_log::check(entry.response == response, $sformatf("model: %s response 0x%02x, expected 0x%02x", where, entry.response, response));
    if (cmd.allowed_errors.size() > 0)
      tb_log::check(cmd.allowed_errors.find_first_index(x) with (x == entry.error_code).size() > 0, $sformatf("model: %s error 0x%02x, expected one of %p", where, entry.error_code, cmd.allowed_errors));
    else
      tb_log::check(entry.error_code == cmd.expected_error, $sformatf("model: %s error 0x%02x, expected 0x%02x", where, entry.error_code, cmd.expected_error));
    tb_log::check(entry.flags == flags, $sformatf("model: %s flags 0x%02x, expected 0x%02x", where, entry.flags, flags));
    tb_log::check(entry.residual == residual, $sformatf("model: %s residual %0d, expected %0d", where, entry.residual, residual));

    if (!cmd.unsent() && !cmd.any_transfer && cmd.desc.direction == DirWrite)
      tb_log::check(cmd.data_out_bytes == cmd.expected_transfer,
                    $sformatf("model: %s completed after %0d of %0d Data Out bytes", where, cmd.data_out_bytes, cmd.expected_transfer));
    if (!cmd.unsent() && !cmd.any_transfer && cmd.desc.direction == DirRead)
      tb_log::check(cmd.read_data.size() == cmd.expected_transfer,
                    $sformatf("model: %s completed after %0d of %0d Data In bytes", where, cmd.read_data.size(), cmd.expected_transfer));

    if (check_image(cmd) && !cmd.unsent() && !cmd.any_transfer && !cmd.skip_read_image && !cmd.data_dropped
        && cmd.desc.direction != DirNone && moved_one_byte_entry(cmd))
      cover_event(CovOneByteEntry);
    cmd.completed = 1'b1;
    mem.revoke(cmd.serial);
    finished.push_back(cmd);
    return head_ok;
  endfunction

  // A 1-byte scatter entry that the transfer passed through
  static function bit moved_one_byte_entry(tb_cmd cmd);
    int unsigned position = 0;
    foreach (cmd.entries[e]) begin
      if (cmd.entries[e].length == 1 && position < cmd.expected_transfer) return 1'b1;
      position += cmd.entries[e].length;
    end
    return 1'b0;
  endfunction

  // HOST MEMORY IMAGE
  // Read data lands through the scatter list, bytes past the transfer keep
  // their old value, and the response buffer holds the answer cut to length.
  function bit check_image(tb_cmd cmd);
    int unsigned position = 0;
    int unsigned response_bytes;
    bit ok = 1'b1;

    if (cmd.desc.direction == DirRead && !cmd.skip_read_image) begin
      int unsigned landed = cmd.data_dropped ? 0 : cmd.read_data.size();
      foreach (cmd.entries[e]) begin
        for (int unsigned i = 0; i < cmd.entries[e].length; i++) begin
          longint unsigned address = cmd.entries[e].address + 64'(i);
          bit [7:0] expected = position < landed ? cmd.read_data[position] : tb_mem::background(address);
          bit [7:0] seen = mem.read8(address);
          if (seen != expected) begin
            tb_log::error($sformatf("model: %s read byte %0d at 0x%0h is 0x%02x, expected 0x%02x",
                                    cmd.describe(), position, address, seen, expected));
            return 1'b0;
          end
          position++;
        end
      end
    end

    response_bytes = 0;
    if (!cmd.unsent() && !cmd.response_dropped && !engine_answer.exists(cmd.serial) && cmd.answer != null && cmd.answer.kind() != TypeNopIn)
      response_bytes = cmd.answer.bytes.size();
    for (int unsigned i = 0; i < cmd.desc.response_length; i++) begin
      longint unsigned address = cmd.desc.response_address + 64'(i);
      bit [7:0] expected = i < response_bytes ? cmd.answer.bytes[i] : tb_mem::background(address);
      bit [7:0] seen = mem.read8(address);
      if (seen != expected) begin
        tb_log::error($sformatf("model: %s response buffer byte %0d is 0x%02x, expected 0x%02x (unwritten 0x%02x)",
                                cmd.describe(), i, seen, expected, tb_mem::background(address)));
        return 1'b0;
      end
    end
    return ok;
  endfunction

  // TASK MANAGEMENT ENTRIES
  function tb_tm_expect expect_tm(int slot, bit [7:0] function_code, int sq = 0, bit [15:0] command_id = 16'h0,
                                  int response = -1);
    tb_tm_expect item = new();
    item.slot = slot;
    item.function_code = function_code;
    item.sq = sq;
    item.command_id = command_id;
    item.response = response;
    tm_expected.push_back(item);
    return item;
  endfunction

  function tb_tm_expect expect_tm_for(int slot, bit [7:0] function_code, tb_cmd target, int response = -1);
    return expect_tm(slot, function_code, target.sq, target.desc.command_id, response);
  endfunction

  static function bit targeted(bit [7:0] function_code);
    return function_code == TmFunctionAbortTask || function_code == TmFunctionQueryTask;
  endfunction

  // The response byte of a request that reached the device follows what the
  // device sent back before the entry was written.
  static function bit [7:0] device_result(tb_dev_tm request);
    if (request.answer == null || !request.delivered) return ResponseTimedOut;
    if (request.rejected()) return ResponseRejected;
    return request.answer.get8(16);
  endfunction

  // OUTCOME and service response of TM_STATUS for an entry response
  static function bit [31:0] slot_status(bit [7:0] response);
    case (response)
      ResponseNotFound: return {16'd0, 8'h00, 4'd0, 3'd2, 1'b0};
      ResponseRejected: return {16'd0, 8'h00, 4'd0, 3'd3, 1'b0};
      ResponseTimedOut: return {16'd0, 8'h00, 4'd0, 3'd4, 1'b0};
      ResponseDeviceLost: return {16'd0, 8'h00, 4'd0, 3'd5, 1'b0};
      ResponseInvalid: return {16'd0, 8'h00, 4'd0, 3'd6, 1'b0};
      default: return {16'd0, response, 4'd0, 3'd1, 1'b0};
    endcase
  endfunction

  function void check_tm_entry(int cq, int index, tb_cpl entry, int tm_cq);
    tb_tm_expect item;
    int slot = int'(entry.raw[4][2:0]);
    bit [7:0] function_code = entry.raw[6];
    bit [7:0] expected;
    string where = $sformatf("CQ %0d entry %0d (slot %0d function 0x%02x SQ %0d id 0x%04x response 0x%02x)", cq, index, slot,
                             function_code, entry.sq, entry.command_id, entry.response);

    tb_log::check(cq == tm_cq, $sformatf("model: %s arrived on CQ %0d, TM_CQ is %0d", where, cq, tm_cq));
    tb_log::check(entry.raw[4][7:3] == 5'd0 && entry.raw[5] == 8'h00 && entry.raw[2][7:5] == 3'd0 && entry.raw[3][7:4] == 4'd0,
                  $sformatf("model: %s reserved bits of bytes 2 to 5 not zero", where));
    for (int i = 8; i < 16; i++) tb_log::check(entry.raw[i] == 8'h00, $sformatf("model: %s byte %0d is 0x%02x", where, i, entry.raw[i]));
    foreach (tm_expected[i]) begin
      if (!tm_expected[i].seen && tm_expected[i].slot == slot && tm_expected[i].function_code == function_code
          && tm_expected[i].sq == int'(entry.sq) && tm_expected[i].command_id == entry.command_id) begin
        item = tm_expected[i];
        break;
      end
    end
    if (item == null) begin
      tb_log::error($sformatf("model: %s matches no task management request", where));
      return;
    end
    item.seen = 1'b1;

    if (item.response >= 0) begin
      expected = 8'(item.response);
    end else begin
      foreach (g_device.tm_requests[i]) begin
        tb_dev_tm request = g_device.tm_requests[i];
        if (request.consumed || request.slot != slot || request.function_code != function_code) continue;
        if (targeted(function_code) && request.target != null && request.target.desc.command_id != entry.command_id) continue;
        if (item.target != null && request.target != item.target) continue;
        item.request = request;
        request.consumed = 1'b1;
        break;
      end
      if (item.request == null && item.target != null) begin
        expected = ResponseNotFound;
        g_device.local_request(slot);
        tb_log::check(not_found_allowed(item), $sformatf("model: %s sent nothing, but its target was sent before the doorbell and not answered: %s",
                                                         where, item.target.describe()));
      end else if (item.request == null) begin
        tb_log::error($sformatf("model: %s for a request that never reached the device", where));
        return;
      end else begin
        expected = device_result(item.request);
      end
    end
    item.result = int'(expected);
    tb_log::check(entry.response == expected, $sformatf("model: %s response 0x%02x, expected 0x%02x", where, entry.response, expected));
  endfunction

  // A targeted request ends as not found only if its target was answered
  // first, or had no tag when the walk passed, so its Command left after
  // the doorbell.
  function bit not_found_allowed(tb_tm_expect item);
    tb_cmd target = item.target;
    return target.answer_delivered || engine_answered(target) || target.times_sent == 0 || target.sent_at > item.rung_at;
  endfunction

  function int unsigned tm_open();
    int unsigned count = 0;
    foreach (tm_expected[i]) if (!tm_expected[i].seen) count++;
    return count;
  endfunction

  function void final_check();
    foreach (live[id]) tb_log::error($sformatf("model: %s never completed", live[id].describe()));
    foreach (tm_expected[i])
      if (!tm_expected[i].seen) tb_log::error($sformatf("model: %s never posted", tm_expected[i].describe()));
    foreach (finished[i]) void'(check_image(finished[i]));
  endfunction
endclass
