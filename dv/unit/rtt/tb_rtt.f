rtl/pkg/mo_pkg.sv
rtl/common/mo_ram_pkg.sv
rtl/rtt/mo_rtt_pkg.sv
rtl/common/mo_fifo.sv
rtl/common/mo_ram_sp_macro.sv
rtl/common/mo_ram_sp.sv
-f rtl/models.f
rtl/rtt/mo_rtt_buf.sv
rtl/rtt/mo_rtt.sv
dv/unit/rtt/tb_rtt.sv
