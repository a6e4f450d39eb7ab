rtl/common/cnmp_pkg.sv
rtl/common/cnmp_hsiao_pkg.sv
rtl/common/cnmp_rst_sync.sv
rtl/common/cnmp_prio_enc.sv
rtl/common/cnmp_arb_rr.sv
rtl/common/cnmp_arb_wrr.sv
rtl/common/cnmp_fifo_flop.sv
rtl/common/cnmp_fifo_ram.sv
rtl/common/cnmp_fp_lzc.sv
rtl/common/cnmp_fp_recip_table.sv
rtl/common/cnmp_fp32_add.sv
rtl/common/cnmp_fp32_mul.sv
rtl/common/cnmp_fp32_div_len.sv
rtl/common/cnmp_fp16_to_fp32.sv
rtl/common/cnmp_bf16_to_fp32.sv
rtl/common/cnmp_fp_dequant.sv
rtl/common/cnmp_hsiao_enc.sv
rtl/common/cnmp_hsiao_dec.sv
