[tasks]
reach
order

[options]
reach: mode cover
reach: depth 9
order: mode bmc
order: depth 9

[engines]
reach: smtbmc yices
order: abc bmc3

[script]
read_slang cnmp_pkg.sv cnmp_prio_enc.sv cnmp_arb_rr.sv cnmp_fifo_flop.sv cnmp_fp_lzc.sv cnmp_fp16_to_fp32.sv cnmp_rank_rr_release.sv cnmp_fv_rank_rr_release.sv --top cnmp_fv_rank_rr_release
prep -top cnmp_fv_rank_rr_release

[files]
rtl/common/cnmp_pkg.sv
rtl/common/cnmp_prio_enc.sv
rtl/common/cnmp_arb_rr.sv
rtl/common/cnmp_fifo_flop.sv
rtl/common/cnmp_fp_lzc.sv
rtl/common/cnmp_fp16_to_fp32.sv
rtl/rank/cnmp_rank_rr_release.sv
dv/formal/cnmp_fv_rank_rr_release.sv
