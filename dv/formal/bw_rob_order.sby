[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -f ../../rtl.f bw_rob_order_fv.sv --top bw_rob_order_fv -G ENTRIES=4 -G ID_BITS=1
prep -top bw_rob_order_fv
flatten
# Fix start values at zero so that the unused IDs fall away. The link record and the burst records are
# read only after a link has written them, and the tail flags are reset in the first cycle.
setattr -set init 28'b0 w:u_order.link_info_q
setattr -set init 112'b0 w:u_order.info_q
setattr -set init 256'b0 w:u_order.tail_valid_q
opt
techmap
opt -fast
opt_dff
opt_clean

[files]
dv/formal/bw_rob_order_fv.sv
