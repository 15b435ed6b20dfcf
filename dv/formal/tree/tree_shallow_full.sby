# Bounded at 62 steps with the job held to four runs of four keys, sent in steps 6 to 9
# (FULL_JOB). In this job the shallow cell first decides a request in a settled tree in step 59
# (c_shallow_req in tree_settled.sby), the first step in which a_shallow can fail, so the depth
# checks that step and the two after it. Each further step costs two to three times the one before.
[options]
mode bmc
depth 62

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D PROOF_SHALLOW -D FULL_JOB --top ibs_tree_formal -G LEVELS=3 -G DEEP_LEVELS=1 -G KEY_W=4 \
  ibs_pkg.sv ibs_secded_pkg.sv ibs_job_if.sv ibs_keyslot_if.sv ibs_tree_out_if.sv ibs_pop_if.sv ibs_err_if.sv ibs_ram_1r1w.sv ibs_secded_enc.sv ibs_secded_dec.sv ibs_fifo.sv ibs_tree_retry_q.sv ibs_tree_table.sv ibs_tree_store.sv ibs_tree_leaf_table.sv ibs_tree_leaf_src.sv ibs_tree_cell_admit.sv ibs_tree_cell_cmp.sv ibs_tree_cell_table.sv ibs_tree_cell_pend.sv ibs_tree_cell_flight.sv ibs_tree_cell_out.sv ibs_tree_cell.sv ibs_stall_predictor.sv ibs_tree_ctrl.sv ibs_tree_report.sv ibs_tree.sv ibs_tree_formal.sv 
setundef -undriven -anyseq
prep -top ibs_tree_formal
memory_map
opt -fast

[files]
rtl/common/ibs_pkg.sv
rtl/common/ibs_secded_pkg.sv
rtl/common/if/ibs_job_if.sv
rtl/common/if/ibs_keyslot_if.sv
rtl/common/if/ibs_tree_out_if.sv
rtl/common/if/ibs_pop_if.sv
rtl/common/if/ibs_err_if.sv
rtl/common/ibs_ram_1r1w.sv
rtl/common/ibs_secded_enc.sv
rtl/common/ibs_secded_dec.sv
rtl/common/ibs_fifo.sv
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
dv/formal/tree/ibs_tree_formal.sv
