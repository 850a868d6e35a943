class tb_model;
  tb_mem mem;
  tb_cmd live[int];                          // by command identifier
  tb_cmd finished[$];
  int unsigned completions;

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

  // EXPECTED ENTRY
  function void predict(tb_cmd cmd, output bit [7:0] status, output bit [7:0] response,
                        output bit [7:0] flags, output bit [31:0] residual);
    status = 8'h00;
    response = 8'h00;
    flags = 8'h00;
    residual = 32'h0;
    if (cmd.not_sent) begin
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

    if (!cmd.not_sent && !cmd.any_transfer && cmd.desc.direction == DirWrite)
      tb_log::check(cmd.data_out_bytes == cmd.expected_transfer,
                    $sformatf("model: %s completed after %0d of %0d Data Out bytes", where, cmd.data_out_bytes, cmd.expected_transfer));
    if (!cmd.not_sent && !cmd.any_transfer && cmd.desc.direction == DirRead)
      tb_log::check(cmd.read_data.size() == cmd.expected_transfer,
                    $sformatf("model: %s completed after %0d of %0d Data In bytes", where, cmd.read_data.size(), cmd.expected_transfer));

    void'(check_image(cmd));
    cmd.completed = 1'b1;
    mem.revoke(cmd.serial);
    finished.push_back(cmd);
    return head_ok;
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
    if (!cmd.not_sent && !cmd.response_dropped && cmd.answer != null && cmd.answer.kind() != TypeNopIn)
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

  function void final_check();
    foreach (live[id]) tb_log::error($sformatf("model: %s never completed", live[id].describe()));
    foreach (finished[i]) void'(check_image(finished[i]));
  endfunction
endclass
