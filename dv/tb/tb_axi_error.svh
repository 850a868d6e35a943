class tb_axi_error;
  longint unsigned low;
  longint unsigned high;                     // exclusive
  bit [1:0] resp;
  bit on_read;
  bit on_write;
endclass
