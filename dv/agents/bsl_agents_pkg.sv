// Bus agents

package bsl_agents_pkg;

  import bsl_axi_pkg::*;
  import bsl_ref_pkg::*;

  `include "bsl_axi_master.svh"
  `include "bsl_audio_dma.svh"
  `include "bsl_apb_driver.svh"

endpackage
