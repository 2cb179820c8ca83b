// Shared primitives, paths relative to this file (-F)
common/bw_secded_pkg.sv
common/bw_ram_1rw.sv
common/bw_ram_1r1w.sv
common/bw_secded_enc.sv
common/bw_secded_dec.sv
common/bw_fifo.sv
common/bw_rr_arb.sv
common/bw_lfsr.sv
common/bw_pick_from.sv
common/bw_reset_pipe.sv
common/bw_sync.sv
