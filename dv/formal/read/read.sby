[options]
mode bmc
depth 24
timeout 1800

[engines]
abc bmc3

[script]
read_slang -G LEVELS=2 -G ID_COUNT=4 --top ibs_read_formal -f files.f
prep -flatten -top ibs_read_formal

[files]
files.f
