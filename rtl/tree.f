rtl/tree/ibs_tree_retry_q.sv
rtl/tree/ibs_tree_table.sv
rtl/tree/ibs_tree_store.sv
rtl/tree/ibs_tree_leaf_table.sv
rtl/tree/ibs_tree_leaf_src.sv
rtl/tree/ibs_tree_cell_admit.sv
rtl/tree/ibs_tree_cell_cmp.sv
rtl/tree/ibs_tree_cell_table.sv
rtl/tree/ibs_tree_cell_pend.sv
rtl/tree/ibs_tree_cell_flight.sv
rtl/tree/ibs_tree_cell_out.sv
rtl/tree/ibs_tree_cell.sv
rtl/tree/ibs_stall_predictor.sv
rtl/tree/ibs_tree_ctrl.sv
rtl/tree/ibs_tree_report.sv
rtl/tree/ibs_tree.sv
