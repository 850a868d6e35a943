[gold]
read_slang -D SYNTHESIS gold/rtl/link/mo_link_pkg.sv gold/rtl/link/mo_link_regs.sv --top mo_link_regs
prep -top mo_link_regs

[gate]
read_slang -D SYNTHESIS gate/rtl/link/mo_link_pkg.sv gate/rtl/link/mo_link_regs.sv --top mo_link_regs
prep -top mo_link_regs

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
