[tasks]
reach
ownership

[options]
reach: mode cover
reach: depth 4
ownership: mode bmc
ownership: depth 4

[engines]
reach: smtbmc yices
ownership: smtbmc yices

[script]
read_slang cnmp_pkg.sv cnmp_host_mg_pkg.sv cnmp_prio_enc.sv cnmp_arb_rr.sv cnmp_host_mg_slots.sv cnmp_fv_host_mg_slots.sv --top cnmp_fv_host_mg_slots
hierarchy -top cnmp_fv_host_mg_slots
proc
opt_clean

[files]
rtl/common/cnmp_pkg.sv
rtl/host/cnmp_host_mg_pkg.sv
rtl/common/cnmp_prio_enc.sv
rtl/common/cnmp_arb_rr.sv
rtl/host/cnmp_host_mg_slots.sv
dv/formal/cnmp_fv_host_mg_slots.sv
