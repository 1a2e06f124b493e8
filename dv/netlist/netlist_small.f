-GNUM_CHANNELS=1
-GNUM_RANKS=1
-GNUM_PORTS=2
rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/regs/bsl_regs_pkg.sv
rtl/frontend/bsl_axi_port_pkg.sv
rtl/backend/bsl_sched_pkg.sv
rtl/maint/bsl_power_pkg.sv
rtl/maint/bsl_freq_pkg.sv
rtl/maint/bsl_init_pkg.sv
dv/macros/bsl_regfile_model.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
dv/netlist/bsl_top_netlist_wrap.sv
