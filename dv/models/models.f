dv/models/bsl_lpddr4_model.sv
dv/models/bsl_phy_model.sv
dv/models/bsl_clkgen_model.sv
