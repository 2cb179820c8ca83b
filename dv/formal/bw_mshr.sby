[tasks]
mshrs3
mshrs4

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
mshrs3: read_slang -f ../../rtl.f bw_mshr_fv.sv --top bw_mshr_fv -G NUM_MSHRS=3
mshrs4: read_slang -f ../../rtl.f bw_mshr_fv.sv --top bw_mshr_fv -G NUM_MSHRS=4
prep -top bw_mshr_fv

[files]
dv/formal/bw_mshr_fv.sv
