-f rtl/mo_ufshc.f
-f rtl/models.f
+incdir+dv/tb
dv/tb/tb_top_pkg.sv
dv/tb/tb_ctl_if.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_link_sink.sv
dv/tb/tb_link_source.sv
dv/tb/tb_top.sv
dv/formal/mo_fv_props.sv
