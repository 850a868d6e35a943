// Data Out buffer macro with free read data, for proofs that never look at payload bytes.
module fakeram7_256x256 (
    // verilator lint_off UNUSEDSIGNAL
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    // verilator lint_on UNUSEDSIGNAL
    output logic [255:0] rd_out
);

  // Left undriven on purpose, so the proof flow gives a new free value every cycle.
  // verilator lint_off UNDRIVEN
  logic [255:0] free_data;
  // verilator lint_on UNDRIVEN

  assign rd_out = free_data;

endmodule
