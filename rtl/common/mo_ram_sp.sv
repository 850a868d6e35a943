// One-port RAM in flip-flops or tiled from platform macros.
module mo_ram_sp #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  import mo_ram_pkg::*;

  if (Width * Depth <= FlopMaxBits) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_macros
    localparam int unsigned Macro = pick_sp(Width, Depth);
    localparam int unsigned MacroWidth = SpWidth[Macro];
    localparam int unsigned MacroDepth = SpDepth[Macro];
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned NumCols = ceil_div(Width, MacroWidth);
    localparam int unsigned NumBanks = ceil_div(Depth, MacroDepth);
    localparam int unsigned PadWidth = NumCols * MacroWidth;
    localparam int unsigned BankWidth = (NumBanks > 1) ? $clog2(NumBanks) : 1;

    logic [      PadWidth-1:0] wdata_pad;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [     BankWidth-1:0] bank;
    logic [     BankWidth-1:0] rd_bank_q;
    // Padding columns of the last macro are never read.
    // verilator lint_off UNUSEDSIGNAL
    logic [      PadWidth-1:0] bank_rdata [2**BankWidth];
    // verilator lint_on UNUSEDSIGNAL

    assign wdata_pad = PadWidth'(wdata_i);

    // ADDRESS SPLIT
    if (NumBanks > 1) begin : gen_banked
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
      assign bank = addr_i[AddrWidth-1:MacroAddrWidth];
    end else begin : gen_single
      assign macro_addr = MacroAddrWidth'(addr_i);
      assign bank = '0;
    end

    // MACRO ARRAY
    for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
      logic bank_ce;

      assign bank_ce = req_i && (bank == BankWidth'(unsigned'(b)));

      for (genvar c = 0; c < NumCols; c++) begin : gen_col
        mo_ram_sp_macro #(
            .Macro(Macro)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (bank_ce),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_pad[c*MacroWidth+:MacroWidth]),
            .rdata_o(bank_rdata[b][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Rows past the last bank read as zero, so the select never leaves the array.
    for (genvar b = NumBanks; b < 2 ** BankWidth; b++) begin : gen_pad_bank
      assign bank_rdata[b] = '0;
    end

    // READ SELECT
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rd_bank_q <= bank;
      end
    end

    assign rdata_o = bank_rdata[rd_bank_q][Width-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  addr_range_a :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth);
`endif

endmodule
