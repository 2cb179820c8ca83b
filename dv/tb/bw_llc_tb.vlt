`verilator_config

// Commit records read by the testbench
public_flat_rw -module "bw_llc_tb" -var "tb_*"
public_flat_rw -module "*" -var "commit_valid"
public_flat_rw -module "*" -var "commit"

// RAM arrays written by error injection
public_flat_rw -module "bw_ram_1rw" -var "memory"
public_flat_rw -module "bw_ram_1r1w" -var "memory"
