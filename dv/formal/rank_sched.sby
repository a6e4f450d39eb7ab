[tasks]
credits
deficit
first_pick

[options]
credits: mode prove
credits: depth 2
deficit: mode prove
deficit: depth 6
first_pick: mode bmc
first_pick: depth 45

[engines]
credits: smtbmc yices
deficit: smtbmc yices
first_pick: abc bmc3

[script]
credits: read_slang cnmp_pkg.sv cnmp_prio_enc.sv cnmp_rank_sched.sv cnmp_fv_rank_sched.sv --top cnmp_fv_rank_sched
deficit: read_slang -D DEFICIT cnmp_pkg.sv cnmp_prio_enc.sv cnmp_rank_sched.sv cnmp_fv_rank_sched.sv --top cnmp_fv_rank_sched
first_pick: read_slang -D FIRST_PICK cnmp_pkg.sv cnmp_prio_enc.sv cnmp_rank_sched.sv cnmp_fv_rank_sched.sv --top cnmp_fv_rank_sched
prep -top cnmp_fv_rank_sched

[files]
rtl/common/cnmp_pkg.sv
rtl/common/cnmp_prio_enc.sv
rtl/rank/cnmp_rank_sched.sv
dv/formal/cnmp_fv_rank_sched.sv
