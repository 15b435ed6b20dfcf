# Mutant row M46 against the tree table with the reads of the sweep hidden
read_slang --top ibs_tree_table_view -f rtl/common.f rtl/tree/ibs_tree_table.sv dv/mutants/ibs_tree_table_view.sv
prep -flatten -top ibs_tree_table_view
rename ibs_tree_table_view gold
design -stash gold
read_slang --top ibs_tree_table_view -f rtl/common.f build/equiv/tree_table_forward_reset/ibs_tree_table.sv dv/mutants/ibs_tree_table_view.sv
prep -flatten -top ibs_tree_table_view
rename ibs_tree_table_view gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
equiv_make -blacklist dv/mutants/tree_table_forward_reset.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
