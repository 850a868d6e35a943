[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top mo_fv_tag_live \
  mo_pkg.sv mo_fifo.sv mo_skid.sv mo_rr_arb.sv mo_ram_pkg.sv mo_ram_sp.sv \
  mo_tag.sv mo_tm.sv mo_tm_retire.sv mo_fv_tm_env.sv mo_fv_tag_live.sv
prep -top mo_fv_tag_live

[files]
../../rtl/pkg/mo_pkg.sv
../../rtl/common/mo_fifo.sv
../../rtl/common/mo_skid.sv
../../rtl/common/mo_rr_arb.sv
../../rtl/common/mo_ram_pkg.sv
../../rtl/common/mo_ram_sp.sv
../../rtl/tag/mo_tag.sv
../../rtl/tm/mo_tm.sv
../../rtl/tm/mo_tm_retire.sv
mo_fv_tm_env.sv
mo_fv_tag_live.sv
