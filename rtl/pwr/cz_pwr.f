rtl/pwr/cz_pwr.sv
