dv/cover/bsl_sched_cover.sv
dv/cover/bsl_refresh_cover.sv
dv/cover/bsl_power_cover.sv
dv/cover/bsl_freq_cover.sv
dv/cover/bsl_errors_cover.sv
dv/cover/bsl_channel_cover.sv
dv/cover/bsl_queue_cover.sv
dv/cover/bsl_tracker_cover.sv
dv/cover/bsl_rdata_cover.sv
dv/cover/bsl_axi_cover.sv
dv/cover/bsl_timing_cover.sv
dv/cover/bsl_spacing_cover.sv
