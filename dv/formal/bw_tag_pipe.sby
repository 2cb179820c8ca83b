[tasks]
proof
reach

[options]
proof: mode bmc
proof: depth 20
reach: mode cover
reach: depth 14
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -f ../../rtl.f bw_tag_pipe_fv.sv --top bw_tag_pipe_fv -G NUM_WAYS=2 -G NUM_SETS=2 -G NUM_MSHRS=2 -G LINE_BITS=2
prep -top bw_tag_pipe_fv

[files]
dv/formal/bw_tag_pipe_fv.sv
