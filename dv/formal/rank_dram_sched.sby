[tasks]
reach
rules

[options]
reach: mode cover
reach: depth 8
rules: mode bmc
rules: depth 8

[engines]
reach: smtbmc yices
rules: abc bmc3

[script]
read_slang cnmp_pkg.sv cnmp_prio_enc.sv cnmp_rank_ds_oldest.sv cnmp_rank_ds_bank_timer.sv cnmp_rank_dram_sched.sv cnmp_rank_window.sv cnmp_fv_rank_dram_sched.sv --top cnmp_fv_rank_dram_sched
prep -top cnmp_fv_rank_dram_sched

[files]
rtl/common/cnmp_pkg.sv
rtl/common/cnmp_prio_enc.sv
rtl/rank/cnmp_rank_ds_oldest.sv
rtl/rank/cnmp_rank_ds_bank_timer.sv
rtl/rank/cnmp_rank_dram_sched.sv
rtl/rank/cnmp_rank_window.sv
dv/formal/cnmp_fv_rank_dram_sched.sv
