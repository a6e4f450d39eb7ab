rtl/common/chk/cnmp_fifo_chk.sv
rtl/common/chk/cnmp_fifo_ram_chk.sv
rtl/common/chk/cnmp_arb_chk.sv
rtl/common/chk/cnmp_ram_chk.sv
rtl/common/chk/cnmp_common_bind.sv
