// ASAP7 macro tiling for builds with BW_ASAP7_MACROS, paths relative to this file (-F)
macros/bw_asap7_pkg.sv
macros/bw_asap7_ram_tile.sv
macros/bw_asap7_regfile_tile.sv
macros/bw_ram_1rw_asap7.sv
macros/bw_ram_1r1w_asap7.sv
