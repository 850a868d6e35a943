[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top mo_fv_tag_live \
  mo_pkg.sv mo_fifo.sv mo_skid.sv mo_ram_pkg.sv mo_ram_sp.sv mo_tag.sv mo_fv_tag_live.sv
prep -top mo_fv_tag_live
memory_map
opt_clean

[files]
../../rtl/pkg/mo_pkg.sv
../../rtl/common/mo_fifo.sv
../../rtl/common/mo_skid.sv
../../rtl/common/mo_ram_pkg.sv
../../rtl/common/mo_ram_sp.sv
mo_fv_tag_live.sv
../../rtl/tag/mo_tag.sv
