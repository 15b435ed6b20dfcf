rtl/read/ibs_read_pkg.sv
rtl/read/ibs_read_issue.sv
rtl/read/ibs_read_sums_lane.sv
rtl/read/ibs_read_sums_acc.sv
rtl/read/ibs_read_sums.sv
rtl/read/ibs_read_route.sv
rtl/read/ibs_read_beats.sv
rtl/read/ibs_read_ctrl.sv
rtl/read/ibs_read_pick.sv
rtl/read/ibs_read_split.sv
rtl/read/ibs_read_fifo.sv
rtl/read/ibs_read_ids.sv
rtl/read/ibs_read_tag_state.sv
rtl/read/ibs_read_tag_chain.sv
rtl/read/ibs_read_tag_fields.sv
rtl/read/ibs_read_tags.sv
rtl/read/ibs_read_timer.sv
rtl/read/ibs_read_commit.sv
rtl/read/ibs_read_ar.sv
rtl/read/ibs_read_report.sv
rtl/read/ibs_read_finish.sv
rtl/read/ibs_read_sched.sv
