[gold]
read_slang --keep-hierarchy --top ibs_read_route -f rtl/common.f rtl/read/ibs_read_pkg.sv rtl/read/ibs_read_split.sv rtl/read/ibs_read_route.sv
blackbox ibs_ram_1r1w* ibs_fifo* ibs_secded_dec*
prep -top ibs_read_route

[gate]
read_slang --keep-hierarchy --top ibs_read_route -f rtl/common.f rtl/read/ibs_read_pkg.sv rtl/read/ibs_read_split.sv build/eqy/read_route_lane_loop/ibs_read_route.sv
blackbox ibs_ram_1r1w* ibs_fifo* ibs_secded_dec*
prep -top ibs_read_route

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
