# Unbounded, by k-induction of length 12. The harness asserts the invariants that carry the
# induction and holds only up to LEVELS 4. It assumes that the move queue never overflows,
# which free raises and take-offs can make happen at this size.
[options]
mode prove
depth 12
timeout 2400

[engines]
smtbmc yices

[script]
read_slang -D PROOF_ONCE -G LEVELS=2 -G KEY_W=4 --top ibs_forecast_formal -f files.f
prep -flatten -top ibs_forecast_formal
memory_map
opt -fast

[files]
files.f
