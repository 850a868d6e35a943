[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS --top mo_fv_tm_retire -G RetireDepth=9 \
  mo_pkg.sv mo_rr_arb.sv mo_tm.sv mo_tm_retire.sv mo_fv_tm_env.sv mo_fv_tm_retire.sv
prep -top mo_fv_tm_retire

[files]
../../rtl/pkg/mo_pkg.sv
../../rtl/common/mo_rr_arb.sv
../../rtl/tm/mo_tm.sv
../../rtl/tm/mo_tm_retire.sv
mo_fv_tm_env.sv
mo_fv_tm_retire.sv
