+define+SCHED_TIMING_STUB
-f rtl/bsl_common.f
dv/unit/sched/tb_sched_pkg.sv
dv/unit/sched/tb_sched_timing_stub.sv
dv/unit/sched/tb_sched.sv
dv/unit/sched/tb_sched_small.sv
dv/cover/bsl_sched_cover.sv
