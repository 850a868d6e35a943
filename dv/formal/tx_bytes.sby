[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top mo_fv_tx_bytes mo_pkg.sv mo_fifo.sv mo_skid.sv mo_tx.sv mo_fv_tx_bytes.sv
prep -top mo_fv_tx_bytes

[files]
../../rtl/pkg/mo_pkg.sv
../../rtl/common/mo_fifo.sv
../../rtl/common/mo_skid.sv
../../rtl/tx/mo_tx.sv
mo_fv_tx_bytes.sv
