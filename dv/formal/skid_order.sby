[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top mo_fv_skid_order mo_pkg.sv mo_skid.sv mo_fv_skid_order.sv
prep -top mo_fv_skid_order

[files]
../../rtl/pkg/mo_pkg.sv
../../rtl/common/mo_skid.sv
mo_fv_skid_order.sv
