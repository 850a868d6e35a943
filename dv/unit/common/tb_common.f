rtl/common/mo_ram_pkg.sv
rtl/common/mo_fifo.sv
rtl/common/mo_skid.sv
rtl/common/mo_rr_arb.sv
rtl/common/mo_ram_sp_macro.sv
rtl/common/mo_ram_tp_macro.sv
rtl/common/mo_ram_sp.sv
rtl/common/mo_ram_2p.sv
-f rtl/models.f
dv/unit/common/tb_rand.sv
dv/unit/common/tb_fifo_check.sv
dv/unit/common/tb_arb_check.sv
dv/unit/common/tb_ram_check.sv
dv/unit/common/tb_common.sv
