+define+BSL_RTL_PROBES
-f rtl/bsl_large.f
-f dv/models/models.f
dv/formal/bsl_sched_bind.sv
+incdir+dv/agents
+incdir+dv/tb
+incdir+dv/tests
dv/ref/bsl_ref_model.sv
dv/agents/bsl_axi_if.sv
dv/agents/bsl_apb_if.sv
dv/agents/bsl_agents_pkg.sv
dv/tb/bsl_tb_if.sv
dv/tests/bsl_top_test_pkg.sv
dv/tb/tb_top.sv
-f dv/cover/cover.f
