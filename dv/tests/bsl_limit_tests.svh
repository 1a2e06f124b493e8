// Switch payments near the postponement limit

class bsl_limit_tests extends bsl_escalate_tests;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

endclass
