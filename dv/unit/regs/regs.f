rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/regs/bsl_regs_pkg.sv
rtl/regs/bsl_regs_general.sv
rtl/regs/bsl_regs_timing.sv
rtl/regs/bsl_regs_maint.sv
rtl/regs/bsl_regs_tables.sv
rtl/regs/bsl_regs_control.sv
rtl/regs/bsl_regs_errors.sv
rtl/regs/bsl_regs_counters.sv
rtl/regs/bsl_regs.sv
+incdir+dv/unit/regs
dv/unit/regs/regs_header.c
dv/unit/regs/tb_regs.sv
dv/cover/bsl_errors_cover.sv
