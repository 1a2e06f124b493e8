rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/pkg/bsl_cfg_pkg.sv
rtl/common/bsl_ram_1r1w.sv
rtl/frontend/bsl_axi_port_pkg.sv
rtl/frontend/bsl_axi_fifo.sv
rtl/frontend/bsl_axi_addr.sv
rtl/frontend/bsl_axi_split.sv
rtl/frontend/bsl_axi_rdata.sv
rtl/frontend/bsl_axi_wdata.sv
rtl/frontend/bsl_axi_stat.sv
rtl/frontend/bsl_axi_audio_banks.sv
rtl/frontend/bsl_axi_port.sv
dv/unit/axi_port/tb_axi_port_env.sv
dv/unit/axi_port/tb_axi_port.sv
dv/cover/bsl_axi_cover.sv
dv/cover/bsl_rdata_cover.sv
