// Behavioural model of a platform register file macro with one read and one write port.
module mo_model_ram_2p #(
    parameter int unsigned Bits = 64,
    parameter int unsigned WordDepth = 64,
    localparam int unsigned AddrWidth = $clog2(WordDepth)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [     Bits-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [     Bits-1:0] wdata_in,
    input  logic [     Bits-1:0] wmask_in
);

  logic [Bits-1:0] mem[WordDepth];

  // A read and a write of one row in one cycle return the old row.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
