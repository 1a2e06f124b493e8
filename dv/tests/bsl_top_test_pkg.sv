// Top-level environment and tests

package bsl_top_test_pkg;

  import bsl_pkg::*;
  import bsl_axi_pkg::*;
  import bsl_ref_pkg::*;
  import bsl_agents_pkg::*;

  `include "bsl_spacing_monitor.svh"
  `include "bsl_audio_guard.svh"
  `include "bsl_top_env.svh"
  `include "bsl_top_tests.svh"
  `include "bsl_spacing_tests.svh"
  `include "bsl_maint_tests.svh"
  `include "bsl_switch_tests.svh"
  `include "bsl_hazard_tests.svh"
  `include "bsl_audio_rule_tests.svh"
  `include "bsl_edge_tests.svh"
  `include "bsl_corner_tests.svh"
  `include "bsl_refresh_rule_tests.svh"
  `include "bsl_feature_tests.svh"
  `include "bsl_release_tests.svh"
  `include "bsl_gap_tests.svh"
  `include "bsl_late_tests.svh"
  `include "bsl_soak_tests.svh"
  `include "bsl_fault_tests.svh"
  `include "bsl_escalate_tests.svh"
  `include "bsl_limit_tests.svh"
  `include "bsl_lead_tests.svh"

endpackage
