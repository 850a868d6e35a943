// TASK MANAGEMENT CODES
localparam bit [7:0] TmFunctionAbortTask = 8'h01;
localparam bit [7:0] TmFunctionClearTaskSet = 8'h04;
localparam bit [7:0] TmFunctionLuReset = 8'h08;
localparam bit [7:0] TmFunctionTargetReset = 8'h10;
localparam bit [7:0] TmFunctionQueryTask = 8'h80;
localparam bit [7:0] TmServiceComplete = 8'h00;
localparam bit [7:0] TmServiceFailed = 8'h05;
localparam bit [7:0] TmServiceSucceeded = 8'h08;

typedef enum int {
  TmAnswerComplete,                          // FUNCTION COMPLETE
  TmAnswerSucceeded,                         // FUNCTION SUCCEEDED
  TmAnswerFailed,                            // FUNCTION FAILED
  TmAnswerReject,
  TmAnswerNever,
  TmAnswerManual                             // the test answers through answer_tm()
} tm_policy_e;

class tb_dev_task;
  tb_cmd cmd;
  bit [7:0] tag;
  bit [7:0] lun;
  bit [1:0] direction;
  int unsigned transfer;                     // bytes moved before the answer
  int unsigned sent;                         // Data In bytes sent
  int unsigned granted;                      // bytes granted by RTT
  int unsigned received;                     // Data Out bytes received
  int unsigned lost;                         // of those, bytes of Data Out cut by a link reset
  int unsigned grant_end[$];                 // open grants, oldest first
  longint unsigned grant_made[int unsigned]; // cycle each RTT was made, by its grant end
  int unsigned grant_index;
  tb_upiu answer;
  bit answer_queued;
  longint unsigned ready_cycle;
  bit held;                                  // sends nothing until released
endclass

class tb_dev_tm;
  tb_upiu request;
  int slot;
  int seq;
  bit [7:0] function_code;
  bit [7:0] lun;
  bit [7:0] target_tag;
  tb_cmd target;                             // task the device held under the target tag
  longint unsigned arrival;
  tm_policy_e policy;
  longint unsigned due;                      // cycle of an automatic answer
  tb_upiu answer;
  bit delivered;
  bit consumed;                              // matched to a completion entry

  function bit rejected();
    return answer != null && answer.kind() == TypeReject;
  endfunction

  function string describe();
    return $sformatf("TM request slot %0d seq %0d function 0x%02x LUN 0x%02x target tag %0d", slot, seq, function_code,
                     lun, target_tag);
  endfunction
endclass
