`verilator_config

// Commit records read by the testbench
public_flat_rw -module "bw_llc_tb" -var "tb_*"
public_flat_rw -module "*" -var "commit_valid"
public_flat_rw -module "*" -var "commit"
