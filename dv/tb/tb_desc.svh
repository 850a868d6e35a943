class tb_desc;
  bit [1:0] kind;
  bit [1:0] direction;
  bit [7:0] lun;
  bit [15:0] command_id;
  bit [31:0] expected_length;
  bit [15:0] scatter_count;
  bit [15:0] response_length;
  bit [7:0] query_function;
  bit [7:0] opaque[16];
  longint unsigned scatter_address;
  longint unsigned response_address;

  function void encode(ref bit [7:0] bytes[$]);
    bytes.delete();
    repeat (DescBytes) bytes.push_back(8'h00);
    bytes[0] = {4'b0000, direction, kind};
    bytes[1] = lun;
    bytes[2] = command_id[7:0];
    bytes[3] = command_id[15:8];
    for (int i = 0; i < 4; i++) bytes[4 + i] = expected_length[8*i +: 8];
    bytes[8] = scatter_count[7:0];
    bytes[9] = scatter_count[15:8];
    bytes[10] = response_length[7:0];
    bytes[11] = response_length[15:8];
    bytes[12] = query_function;
    for (int i = 0; i < 16; i++) bytes[16 + i] = opaque[i];
    for (int i = 0; i < 8; i++) bytes[32 + i] = 8'(scatter_address >> (8 * i));
    for (int i = 0; i < 8; i++) bytes[40 + i] = 8'(response_address >> (8 * i));
  endfunction
endclass
