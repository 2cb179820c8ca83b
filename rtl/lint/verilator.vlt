`verilator_config

// The decoder's 'double' output is part of the shared primitive interface. Verilator renames it in the C++ it writes.
lint_off -rule SYMRSVDWORD -file "*rtl/common/bw_secded_dec.sv" -match "*'double'*"

// The counter strides serve the register header and the testbench. The register block decodes the offset bits.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bw_pkg.sv" -match "*'PART_CNT_STRIDE'*"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bw_pkg.sv" -match "*'STASH_CNT_STRIDE'*"

// Checkers start from random state and keep silent until the first reset or edge, through a testbench-only initial value.
lint_off -rule PROCASSINIT -file "*dv/checkers/*" -match "*reset_seen*"
lint_off -rule PROCASSINIT -file "*dv/checkers/*" -match "*reset_lows_q*"
lint_off -rule PROCASSINIT -file "*dv/checkers/*" -match "*edge_seen*"
