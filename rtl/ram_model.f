rtl/common/ram_model/cnmp_ram_1rw.sv
rtl/common/ram_model/cnmp_ram_1r1w.sv
