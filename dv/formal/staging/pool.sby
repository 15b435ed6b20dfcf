# Bounded at 12 cycles from reset, which covers the fresh lines, the first returns and every
# entry size but not a free list that has wrapped. Left out: the entries between a leaf pop and
# their line's return (E is zero), runs with no chunk left, more than two runs, the forecast tree
# and its dry marks, and bursts that leave the pick-ahead one at a time.
[options]
mode bmc
depth 12
timeout 1800

[engines]
abc bmc3

[script]
read_slang -G LINES=8 --top ibs_pool_formal -f files.f
prep -flatten -top ibs_pool_formal

[files]
files.f
