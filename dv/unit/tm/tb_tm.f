rtl/pkg/mo_pkg.sv
rtl/tm/mo_tm_pkg.sv
rtl/common/mo_rr_arb.sv
rtl/tm/mo_tm_retire.sv
rtl/tm/mo_tm_timer.sv
rtl/tm/mo_tm_walk.sv
rtl/tm/mo_tm_slot.sv
rtl/tm/mo_tm_esc.sv
rtl/tm/mo_tm.sv
dv/unit/tm/tb_tm.sv
