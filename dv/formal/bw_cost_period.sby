[tasks]
parts2
parts3

[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc bitwuzla

[script]
parts2: read_slang -f ../../rtl.f bw_cost_period_fv.sv --top bw_cost_period_fv -G NUM_PARTS=2
parts3: read_slang -f ../../rtl.f bw_cost_period_fv.sv --top bw_cost_period_fv -G NUM_PARTS=3
prep -top bw_cost_period_fv

[files]
dv/formal/bw_cost_period_fv.sv
