class tb_axi_burst;
  bit [3:0] id;
  longint unsigned address;
  int unsigned beats;
  int unsigned beat;
  longint unsigned ready_cycle;
  bit [1:0] resp;
  longint unsigned write_address[$];
  bit [7:0] write_value[$];

  function longint unsigned aligned();
    return address & ~64'hF;
  endfunction

  function longint unsigned last_byte();
    return aligned() + 64'(beats) * 64'd16 - 64'd1;
  endfunction
endclass
