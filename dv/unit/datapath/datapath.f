rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/common/bsl_ram_1r1w.sv
rtl/backend/bsl_dp_wdb.sv
rtl/backend/bsl_dp_wr_align.sv
rtl/backend/bsl_dp_fwd.sv
rtl/backend/bsl_dp_tracker.sv
rtl/backend/bsl_dp_rd_capture.sv
rtl/backend/bsl_datapath.sv
dv/unit/datapath/tb_datapath.sv
dv/cover/bsl_tracker_cover.sv
