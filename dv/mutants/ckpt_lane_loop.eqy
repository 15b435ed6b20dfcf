[gold]
read_slang --keep-hierarchy --top ibs_ckpt_lint -f rtl/common.f -f rtl/ckpt.f dv/unit/ckpt/ibs_ckpt_lint.sv
blackbox ibs_ckpt_table* ibs_ram_fifo* ibs_secded_enc* ibs_secded_dec* ibs_fifo*
prep -top ibs_ckpt_lint

[gate]
read_slang --keep-hierarchy --top ibs_ckpt_lint -f rtl/common.f rtl/ckpt/ibs_ckpt_lane.sv rtl/ckpt/ibs_ckpt_table.sv build/eqy/ckpt_lane_loop/ibs_ckpt_queue.sv rtl/ckpt/ibs_ckpt_ctrl.sv rtl/ckpt/ibs_ckpt.sv dv/unit/ckpt/ibs_ckpt_lint.sv
blackbox ibs_ckpt_table* ibs_ram_fifo* ibs_secded_enc* ibs_secded_dec* ibs_fifo*
prep -top ibs_ckpt_lint

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
