rtl/keynorm/ibs_key_norm.sv
rtl/keynorm/ibs_key_check.sv
