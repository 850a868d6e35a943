// Behavioural model of a one-port platform memory macro at its pins.
module mo_model_ram_sp #(
    parameter int unsigned Bits = 32,
    parameter int unsigned WordDepth = 256,
    localparam int unsigned AddrWidth = $clog2(WordDepth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [     Bits-1:0] wd_in,
    output logic [     Bits-1:0] rd_out
);

  logic [Bits-1:0] mem[WordDepth];

  // A write cycle leaves the read data unknown, as the macro does not define it.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
