rtl/pkg/mo_pkg.sv
rtl/common/mo_ram_pkg.sv
rtl/dma/mo_dma_pkg.sv
rtl/common/mo_fifo.sv
rtl/common/mo_skid.sv
rtl/common/mo_rr_arb.sv
rtl/common/mo_ram_sp_macro.sv
rtl/common/mo_ram_tp_macro.sv
rtl/common/mo_ram_sp.sv
rtl/common/mo_ram_2p.sv
-f rtl/models.f
rtl/dma/mo_dma_axi_rd.sv
rtl/dma/mo_dma_axi_wr.sv
rtl/dma/mo_dma_list.sv
rtl/dma/mo_dma_cursor.sv
rtl/dma/mo_dma_din.sv
rtl/dma/mo_dma_dout.sv
rtl/dma/mo_dma.sv
dv/unit/dma/tb_dma.sv
