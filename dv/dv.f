// Basswood LLC bound checkers, paths relative to this file (-F)
checkers/bw_cost_chk.sv
checkers/bw_data_array_chk.sv
checkers/bw_data_read_chk.sv
checkers/bw_fifo_chk.sv
checkers/bw_fill_buf_chk.sv
checkers/bw_ingress_chk.sv
checkers/bw_maint_chk.sv
checkers/bw_mshr_chk.sv
checkers/bw_ram_1rw_chk.sv
checkers/bw_regs_chk.sv
checkers/bw_repl_chk.sv
checkers/bw_replay_q_chk.sv
checkers/bw_resp_chk.sv
checkers/bw_rob_order_chk.sv
checkers/bw_rsp_xbar_chk.sv
checkers/bw_tag_pipe_chk.sv
checkers/bw_writeback_chk.sv
checkers/bw_way_power_chk.sv
checkers/bw_tag_pipe_cover.sv
checkers/bw_cost_cover.sv
checkers/bw_writeback_cover.sv
checkers/bw_way_fault_cover.sv
checkers/bw_way_fault_irq_cover.sv
