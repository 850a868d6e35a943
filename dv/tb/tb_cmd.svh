class tb_cmd;
  int serial;
  tb_desc desc;
  int sq;
  int cq;
  int slot;
  longint unsigned position;                 // slot counted from the queue's start, without wrapping
  tb_sg_entry entries[$];

  // DEVICE PLAN
  plan_e plan = PlanGood;
  int unsigned partial_bytes;                // Data In or Data Out moved before a CHECK CONDITION
  bit manual;                                // the test sends every packet for it
  bit lenient_data;                          // Data Out payload kept, not compared

  // EXPECTED OUTCOME
  bit not_sent;                              // stopped by the descriptor checks
  bit may_stay_unsent;                       // either never sent or sent, decided by the engine
  bit [7:0] expected_error;
  bit [7:0] allowed_errors[$];               // any of these, when not empty
  bit any_transfer;                          // data amount not predicted
  bit data_dropped;                          // no read byte may land
  bit skip_read_image;
  bit response_dropped;                      // response buffer keeps its old bytes
  bit [7:0] write_data[$];                   // bytes of the scatter list in transfer order

  // DEVICE RECORD
  int unsigned times_sent;
  tb_upiu answer;
  bit [7:0] read_data[$];                    // Data In payload in offset order
  realtime sent_at;                          // last beat of the Command taken by the device
  bit answer_delivered;                      // its answer has left the link model
  bit dropped;                               // aborted before it was sent, so it must never arrive
  int unsigned data_out_bytes;
  tb_upiu data_out_log[$];
  int unsigned expected_transfer;

  bit completed;

  function bit unsent();
    return not_sent || (may_stay_unsent && times_sent == 0);
  endfunction

  function bit [7:0] opcode();
    return desc.opaque[0];
  endfunction

  function int unsigned lba();
    return {desc.opaque[2], desc.opaque[3], desc.opaque[4], desc.opaque[5]};
  endfunction

  function int unsigned blocks();
    return {16'h0000, desc.opaque[7], desc.opaque[8]};
  endfunction

  // Host address of one transfer byte, 0 when outside the list
  function longint unsigned address_of(int unsigned offset);
    foreach (entries[e]) begin
      if (offset < entries[e].length) return entries[e].address + 64'(offset);
      offset -= entries[e].length;
    end
    return 0;
  endfunction

  function string describe();
    return $sformatf("cmd 0x%04x (serial %0d) sq %0d slot %0d op 0x%02x lun 0x%02x dir %0d len %0d lba %0d plan %s entries %0d",
                     desc.command_id, serial, sq, slot, opcode(), desc.lun, desc.direction,
                     desc.expected_length, lba(), plan.name(), entries.size());
  endfunction
endclass
