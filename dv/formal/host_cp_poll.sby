[tasks]
reach
credits

[options]
reach: mode cover
reach: depth 24
credits: mode prove
credits: depth 3

[engines]
reach: smtbmc yices
credits: smtbmc bitwuzla

[script]
! sed -e 's/PKT_RD_LATENCY_MAX = 32;/PKT_RD_LATENCY_MAX = 2;/' cnmp_pkg.sv > cnmp_pkg_small.sv
read_slang cnmp_pkg_small.sv cnmp_host_cp_pkg.sv cnmp_prio_enc.sv cnmp_host_cp_poll.sv cnmp_fv_host_cp_poll.sv --top cnmp_fv_host_cp_poll
prep -top cnmp_fv_host_cp_poll

[files]
rtl/common/cnmp_pkg.sv
rtl/host/cnmp_host_cp_pkg.sv
rtl/common/cnmp_prio_enc.sv
rtl/host/cnmp_host_cp_poll.sv
dv/formal/cnmp_fv_host_cp_poll.sv
