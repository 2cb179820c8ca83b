[tasks]
ways8
ways10
ways12
ways16

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
ways8: read_slang -f ../../rtl.f bw_repl_fv.sv --top bw_repl_fv -G NUM_WAYS=8
ways10: read_slang -f ../../rtl.f bw_repl_fv.sv --top bw_repl_fv -G NUM_WAYS=10
ways12: read_slang -f ../../rtl.f bw_repl_fv.sv --top bw_repl_fv -G NUM_WAYS=12
ways16: read_slang -f ../../rtl.f bw_repl_fv.sv --top bw_repl_fv -G NUM_WAYS=16
prep -top bw_repl_fv

[files]
dv/formal/bw_repl_fv.sv
