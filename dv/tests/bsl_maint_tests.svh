// Refresh, power-state, power-up and PHY window tests

class bsl_maint_tests extends bsl_spacing_tests;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

  // Select a test of this class by its base name
  virtual task run_more(string base, int cycles, output bit found);
    found = 1;
    case (base)
      default: super.run_more(base, cycles, found);
    endcase
  endtask

endclass
