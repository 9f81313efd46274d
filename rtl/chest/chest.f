rtl/chest/cpd_chest_table_pkg.sv
rtl/chest/cpd_chest.sv
