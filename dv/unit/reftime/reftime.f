rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/common/bsl_sync.sv
rtl/common/bsl_reftime.sv
dv/unit/reftime/tb_reftime.sv
