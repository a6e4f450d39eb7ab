[tasks]
reach
order

[options]
reach: mode cover
reach: depth 10
order: mode bmc
order: depth 10

[engines]
reach: smtbmc yices
order: smtbmc bitwuzla

[script]
! sed -e 's/RANK_SLOTS = 32;/RANK_SLOTS = 4;/' -e 's/RSLOT_W = 5;/RSLOT_W = 2;/' -e 's/RB_ENTRIES = 128;/RB_ENTRIES = 4;/' -e 's/RB_IDX_W = 7;/RB_IDX_W = 2;/' cnmp_pkg.sv > cnmp_pkg_small.sv
read_slang cnmp_pkg_small.sv cnmp_prio_enc.sv cnmp_arb_rr.sv cnmp_fifo_flop.sv cnmp_fp_lzc.sv cnmp_fp16_to_fp32.sv cnmp_rank_rr_release.sv cnmp_fv_rank_rr_release.sv --top cnmp_fv_rank_rr_release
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
