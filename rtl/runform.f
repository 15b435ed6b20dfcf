rtl/runform/ibs_rf_sort_layers.sv
rtl/runform/ibs_rf_sort_net.sv
rtl/runform/ibs_rf_gab.sv
rtl/runform/ibs_rf_fetch.sv
rtl/runform/ibs_rf_place.sv
rtl/runform/ibs_run_former.sv
