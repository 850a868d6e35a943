// RAM with one read and one write port, in flip-flops or tiled from register file macros.
module mo_ram_2p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rd_req_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_req_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

  import mo_ram_pkg::*;

  if (Width * Depth <= FlopMaxBits) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_req_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_req_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end else begin : gen_macros
    localparam int unsigned Macro = pick_tp(Width, Depth);
    localparam int unsigned MacroWidth = TpWidth[Macro];
    localparam int unsigned MacroDepth = TpDepth[Macro];
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned NumCols = ceil_div(Width, MacroWidth);
    localparam int unsigned NumBanks = ceil_div(Depth, MacroDepth);
    localparam int unsigned PadWidth = NumCols * MacroWidth;
    localparam int unsigned BankWidth = (NumBanks > 1) ? $clog2(NumBanks) : 1;

    logic [      PadWidth-1:0] wr_data_pad;
    logic [MacroAddrWidth-1:0] rd_macro_addr;
    logic [MacroAddrWidth-1:0] wr_macro_addr;
    logic [     BankWidth-1:0] rd_bank;
    logic [     BankWidth-1:0] wr_bank;
    logic [     BankWidth-1:0] rd_bank_q;
    // Padding columns of the last macro are never read.
    // verilator lint_off UNUSEDSIGNAL
    logic [      PadWidth-1:0] bank_rd_data  [2**BankWidth];
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      wr_data_pad = '0;
      wr_data_pad[Width-1:0] = wr_data_i;
    end

    // ADDRESS SPLIT
    if (NumBanks > 1) begin : gen_banked
      assign rd_macro_addr = rd_addr_i[MacroAddrWidth-1:0];
      assign wr_macro_addr = wr_addr_i[MacroAddrWidth-1:0];
      assign rd_bank = rd_addr_i[AddrWidth-1:MacroAddrWidth];
      assign wr_bank = wr_addr_i[AddrWidth-1:MacroAddrWidth];
    end else begin : gen_single
      always_comb begin
        rd_macro_addr = '0;
        wr_macro_addr = '0;
        rd_macro_addr[AddrWidth-1:0] = rd_addr_i;
        wr_macro_addr[AddrWidth-1:0] = wr_addr_i;
      end
      assign rd_bank = '0;
      assign wr_bank = '0;
    end

    // MACRO ARRAY
    for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
      logic bank_rd_en;
      logic bank_wr_en;

      assign bank_rd_en = rd_req_i && (rd_bank == BankWidth'(unsigned'(b)));
      assign bank_wr_en = wr_req_i && (wr_bank == BankWidth'(unsigned'(b)));

      for (genvar c = 0; c < NumCols; c++) begin : gen_col
        mo_ram_tp_macro #(
            .Macro(Macro)
        ) u_macro (
            .clk_i    (clk_i),
            .rd_en_i  (bank_rd_en),
            .rd_addr_i(rd_macro_addr),
            .rd_data_o(bank_rd_data[b][c*MacroWidth+:MacroWidth]),
            .wr_en_i  (bank_wr_en),
            .wr_addr_i(wr_macro_addr),
            .wr_data_i(wr_data_pad[c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Rows past the last bank read as zero, so the select never leaves the array.
    for (genvar b = NumBanks; b < 2 ** BankWidth; b++) begin : gen_pad_bank
      assign bank_rd_data[b] = '0;
    end

    // READ SELECT
    always_ff @(posedge clk_i) begin
      if (rd_req_i) begin
        rd_bank_q <= rd_bank;
      end
    end

    assign rd_data_o = bank_rd_data[rd_bank_q][Width-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  rd_addr_range_a :
  assert property (@(posedge clk_i) rd_req_i |-> 32'(rd_addr_i) < Depth);
  wr_addr_range_a :
  assert property (@(posedge clk_i) wr_req_i |-> 32'(wr_addr_i) < Depth);
`endif

endmodule
