[gold]
read_slang --keep-hierarchy --top ibs_ckpt_queue -f rtl/common.f rtl/ckpt/ibs_ckpt_queue.sv
blackbox ibs_ram_fifo* ibs_secded_enc* ibs_secded_dec* ibs_fifo*
prep -top ibs_ckpt_queue

[gate]
read_slang --keep-hierarchy --top ibs_ckpt_queue -f rtl/common.f build/eqy/ckpt_lane_loop/ibs_ckpt_queue.sv
blackbox ibs_ram_fifo* ibs_secded_enc* ibs_secded_dec* ibs_fifo*
prep -top ibs_ckpt_queue

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
