# Mutant row M48 against the flop form of the cell channel tables
read_slang --top ibs_tree_cell_table -G CH_W=3 -G OWED_W=4 -G OWED_INIT=8 -f rtl/common.f rtl/tree/ibs_tree_table.sv rtl/tree/ibs_tree_cell_table.sv
prep -flatten -top ibs_tree_cell_table
rename ibs_tree_cell_table gold
design -stash gold
read_slang --top ibs_tree_cell_table -G CH_W=3 -G OWED_W=4 -G OWED_INIT=8 -f rtl/common.f rtl/tree/ibs_tree_table.sv build/equiv/tree_cell_table_loop/ibs_tree_cell_table.sv
prep -flatten -top ibs_tree_cell_table
rename ibs_tree_cell_table gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
