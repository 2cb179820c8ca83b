[options]
mode prove
timeout 540

[engines]
abc pdr

[script]
read_slang -f ../../rtl.f bw_rob_order_fv.sv --top bw_rob_order_fv -G ENTRIES=4 -G ID_BITS=1
prep -top bw_rob_order_fv
flatten
# The link record is read only after an allocation has written it, so its start value is fixed at zero
# to let the unused IDs fall away.
setattr -set init 28'b0 w:u_order.link_info_q
opt

[files]
dv/formal/bw_rob_order_fv.sv
