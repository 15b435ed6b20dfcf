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
