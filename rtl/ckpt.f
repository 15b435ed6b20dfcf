rtl/ckpt/ibs_ckpt_lane.sv
rtl/ckpt/ibs_ckpt_table.sv
rtl/ckpt/ibs_ckpt_queue.sv
rtl/ckpt/ibs_ckpt_ctrl.sv
rtl/ckpt/ibs_ckpt.sv
