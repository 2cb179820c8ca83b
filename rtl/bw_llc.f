// Basswood LLC RTL file list, paths relative to this file (-F)
pkg/bw_pkg.sv
common/bw_secded_pkg.sv
slice/bw_tag_pipe_pkg.sv
if/bw_axi_slave_if.sv
if/bw_axi_mem_if.sv
if/bw_req_if.sv
if/bw_rsp_if.sv
if/bw_rob_alloc_if.sv
if/bw_fetch_if.sv
if/bw_fill_if.sv
if/bw_classify_if.sv
if/bw_data_if.sv
if/bw_fb_if.sv
if/bw_fb_wr_if.sv
if/bw_wb_if.sv
if/bw_maint_if.sv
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
ingress/bw_burst_decode.sv
ingress/bw_wr_collect.sv
ingress/bw_ingress.sv
ingress/bw_req_xbar.sv
resp/bw_rob_order.sv
resp/bw_resp.sv
resp/bw_rsp_xbar.sv
regs/bw_regs_counters.sv
regs/bw_regs_errlog.sv
regs/bw_regs_maint.sv
regs/bw_regs_ways.sv
regs/bw_regs_cost.sv
regs/bw_regs.sv
cost/bw_cost_period.sv
cost/bw_cost.sv
slice/bw_repl_eligible.sv
slice/bw_repl.sv
slice/bw_data_array.sv
slice/bw_fill_buf.sv
slice/bw_writeback.sv
slice/bw_mshr.sv
slice/bw_replay_q.sv
slice/bw_out_q.sv
slice/bw_tag_pipe_tags.sv
slice/bw_tag_pipe_state.sv
slice/bw_tag_pipe_decide.sv
slice/bw_tag_pipe_admit.sv
slice/bw_tag_pipe_lookup.sv
slice/bw_tag_pipe_fix.sv
slice/bw_tag_pipe_weigh.sv
slice/bw_tag_pipe_commit.sv
slice/bw_tag_pipe_back.sv
slice/bw_tag_pipe.sv
slice/bw_slice.sv
maint/bw_maint.sv
top/bw_way_power.sv
top/bw_llc.sv
