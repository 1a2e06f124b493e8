rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/backend/bsl_timing_load.sv
rtl/backend/bsl_timing_counter.sv
rtl/backend/bsl_timing_faw.sv
rtl/backend/bsl_timing_bank.sv
rtl/backend/bsl_timing_rank.sv
rtl/backend/bsl_timing_channel.sv
rtl/backend/bsl_timing.sv
dv/unit/timing/bsl_timing_ref_pkg.sv
dv/unit/timing/bsl_timing_tb.sv
dv/unit/timing/bsl_timing_one_rank_tb.sv
dv/unit/timing/bsl_timing_refpb_tb.sv
dv/cover/bsl_timing_cover.sv
