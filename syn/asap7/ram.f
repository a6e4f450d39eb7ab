syn/asap7/ram/cnmp_asap7_sp_tile.sv
syn/asap7/ram/cnmp_asap7_rf_tile.sv
syn/asap7/ram/cnmp_ram_1rw.sv
syn/asap7/ram/cnmp_ram_1r1w.sv
