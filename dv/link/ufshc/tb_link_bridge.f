+incdir+dv/link/ufshc
dv/link/tb/tb_link_pkg.sv
dv/link/tb/tb_link_channel.sv
dv/link/ufshc/tb_link_ufshc_pkg.sv
dv/link/ufshc/tb_link_bridge.sv
