class tb_dev_task;
  tb_cmd cmd;
  bit [7:0] tag;
  bit [7:0] lun;
  bit [1:0] direction;
  int unsigned transfer;                     // bytes moved before the answer
  int unsigned sent;                         // Data In bytes sent
  int unsigned granted;                      // bytes granted by RTT
  int unsigned received;                     // Data Out bytes received
  int unsigned grant_end[$];                 // open grants, oldest first
  int unsigned grant_index;
  tb_upiu answer;
  bit answer_queued;
  longint unsigned ready_cycle;
endclass
