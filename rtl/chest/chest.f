rtl/chest/cpd_chest.sv
