rtl/htd_ram_tile_pkg.sv
rtl/htd_ram_macro_1rw.sv
rtl/htd_ram_macro_1r1w.sv
