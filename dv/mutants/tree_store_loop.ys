# Mutant row M50 against the flop form of the store tables
read_slang --top ibs_tree_store -G LEVEL=3 -G ENT_W=8 -G DEPTH=8 -G LOOK=3 -f rtl/common.f rtl/tree/ibs_tree_table.sv rtl/tree/ibs_tree_store.sv
prep -flatten -top ibs_tree_store
rename ibs_tree_store gold
design -stash gold
read_slang --top ibs_tree_store -G LEVEL=3 -G ENT_W=8 -G DEPTH=8 -G LOOK=3 -f rtl/common.f rtl/tree/ibs_tree_table.sv build/equiv/tree_store_loop/ibs_tree_store.sv
prep -flatten -top ibs_tree_store
rename ibs_tree_store gate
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
