class tb_cpl;
  bit [15:0] command_id;
  bit [4:0] sq;
  bit phase;
  bit [2:0] kind;
  bit [11:0] sq_head;
  bit [7:0] status;
  bit [7:0] response;
  bit [7:0] error_code;
  bit [7:0] flags;
  bit [31:0] residual;
  bit [7:0] raw[16];

  function void decode(const ref bit [7:0] bytes[16]);
    raw = bytes;
    command_id = {bytes[1], bytes[0]};
    sq = bytes[2][4:0];
    phase = bytes[3][0];
    kind = bytes[3][3:1];
    sq_head = {bytes[5][3:0], bytes[4]};
    status = bytes[6];
    response = bytes[7];
    error_code = bytes[8];
    flags = bytes[9];
    residual = {bytes[15], bytes[14], bytes[13], bytes[12]};
  endfunction

  function string describe();
    return $sformatf("id 0x%04x sq %0d phase %0d kind %0d head %0d status 0x%02x resp 0x%02x error 0x%02x flags 0x%02x residual %0d",
                     command_id, sq, phase, kind, sq_head, status, response, error_code, flags, residual);
  endfunction
endclass
