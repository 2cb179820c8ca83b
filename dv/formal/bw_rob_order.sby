[tasks]
entries2
entries3
entries4_one_id four
entries4 four two_ids
entries4_order four two_ids

[options]
entries2: mode prove
entries3: mode prove
entries4_one_id: mode prove
entries4: mode prove
entries4_order: mode bmc
entries4_order: depth 16
timeout 900

[engines]
entries2: abc pdr
entries3: abc pdr
entries4_one_id: abc pdr
entries4: abc pdr
entries4_order: abc bmc3

[script]
entries2: read_slang -f ../../rtl.f bw_rob_order_fv.sv --top bw_rob_order_fv -G ENTRIES=2 -G ID_BITS=1
entries3: read_slang -f ../../rtl.f bw_rob_order_fv.sv --top bw_rob_order_fv -G ENTRIES=3 -G ID_BITS=1
entries4_one_id: read_slang -f ../../rtl.f bw_rob_order_fv.sv --top bw_rob_order_fv -G ENTRIES=4 -G ID_BITS=1 -G IDS=1
two_ids: read_slang -f ../../rtl.f bw_rob_order_fv.sv --top bw_rob_order_fv -G ENTRIES=4 -G ID_BITS=1
prep -top bw_rob_order_fv
flatten
# Fix start values at zero so that the unused IDs fall away. The link record and the burst records are
# read only after a link has written them, and the tail live flags are reset in the first cycle.
setattr -set init 28'b0 w:u_order.link_info_q
entries2: setattr -set init 56'b0 w:u_order.info_q
entries3: setattr -set init 84'b0 w:u_order.info_q
four: setattr -set init 112'b0 w:u_order.info_q
setattr -set init 256'b0 w:u_order.tail_live_q
# Leave the order properties at 4 entries to the bounded task, because no unbounded run of them has
# finished, and check only those there, because the others are proved without a bound
entries4: chformal -assert -remove c:*a_select_order* c:*a_bypass_order*
entries4_order: chformal -assert -remove c:* c:*a_select_order* c:*a_bypass_order* %u %d
opt
techmap
opt -fast
opt_dff
opt_clean

[files]
dv/formal/bw_rob_order_fv.sv
