// Leads longer than the fine compare and self-refresh entry at 4x

class bsl_lead_tests extends bsl_limit_tests;

  function new(virtual bsl_tb_if tb, virtual bsl_apb_if apb_vif, virtual bsl_axi_if axi_vifs[MAX_PORTS]);
    super.new(tb, apb_vif, axi_vifs);
  endfunction

endclass
