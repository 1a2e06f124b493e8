rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/regs/bsl_regs.sv
dv/unit/regs/regs_header.c
dv/unit/regs/tb_regs.sv
