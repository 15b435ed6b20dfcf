[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang -D PROOF_LIVE -G LEVELS=3 -G KEY_W=2 --top ibs_forecast_formal -f files.f
prep -flatten -top ibs_forecast_formal
memory_map
opt -fast

[files]
files.f
