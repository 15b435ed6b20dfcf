[gold]
read_slang --keep-hierarchy --top ibs_read_beats -f rtl/common.f rtl/read/ibs_read_pkg.sv rtl/read/ibs_read_sums_lane.sv rtl/read/ibs_read_sums_acc.sv rtl/read/ibs_read_sums.sv rtl/read/ibs_read_split.sv rtl/read/ibs_read_beats.sv
blackbox ibs_ram_1r1w* ibs_fifo* ibs_secded_dec* ibs_read_sums*
prep -top ibs_read_beats

[gate]
read_slang --keep-hierarchy --top ibs_read_beats -f rtl/common.f rtl/read/ibs_read_pkg.sv rtl/read/ibs_read_sums_lane.sv rtl/read/ibs_read_sums_acc.sv rtl/read/ibs_read_sums.sv rtl/read/ibs_read_split.sv build/eqy/read_beats_lane_loop/ibs_read_beats.sv
blackbox ibs_ram_1r1w* ibs_fifo* ibs_secded_dec* ibs_read_sums*
prep -top ibs_read_beats

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
