[tasks]
entries
in_flight
release

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
entries: read_slang -f ../../rtl.f bw_writeback_fv.sv --top bw_writeback_fv -G NUM_MSHRS=2 -G LINE_BITS=2
in_flight: read_slang -f ../../rtl.f bw_writeback_fv.sv --top bw_writeback_fv -G NUM_MSHRS=2 -G LINE_BITS=2 -G COUNT_ENTRIES=2
release: read_slang -f ../../rtl.f bw_writeback_fv.sv --top bw_writeback_fv -G NUM_MSHRS=2 -G LINE_BITS=2 -G RELEASE_ENTRIES=4
prep -top bw_writeback_fv

[files]
dv/formal/bw_writeback_fv.sv
