// One platform register file macro with a read and a write port, chosen by index.
module mo_ram_tp_macro #(
    parameter int unsigned Macro = 0,
    localparam int unsigned Width = mo_ram_pkg::TpWidth[Macro],
    localparam int unsigned AddrWidth = $clog2(mo_ram_pkg::TpDepth[Macro])
) (
    input  logic                 clk_i,
    input  logic                 rd_en_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rd_data_o,
    input  logic                 wr_en_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wr_data_i
);

  import mo_ram_pkg::*;

  // The write mask is unused, so every bit of a row is written.
  localparam logic [Width-1:0] FullMask = '1;

  case (tp_macro_e'(Macro))
    TpRegfile128x64: begin : gen_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (FullMask)
      );
    end
    TpRegfile64x64: begin : gen_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (FullMask)
      );
    end
    TpRegfile32x46: begin : gen_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_o),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_i),
          .wmask_in (FullMask)
      );
    end
    default:
    begin : gen_unknown
`ifndef SYNTHESIS
      $error("mo_ram_tp_macro: no register file macro with index %0d", Macro);
`endif
      assign rd_data_o = '0;
    end
  endcase

endmodule
