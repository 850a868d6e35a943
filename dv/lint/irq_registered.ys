# FLATTEN
proc
flatten
opt_clean -purge

# ONE WIRE PER INTERRUPT LINE
splitnets -ports w:irq_o
opt_clean -purge

# EVERY LINE ON THE Q PIN OF A FLIP-FLOP
select -assert-min 1 w:irq_o*
select -assert-none w:irq_o* t:$*dff* %co1:+[Q] %d
