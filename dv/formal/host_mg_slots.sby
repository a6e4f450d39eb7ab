[tasks]
ownership

[options]
ownership: mode bmc
ownership: depth 4

[engines]
ownership: abc bmc3

[script]
read_slang cnmp_pkg.sv cnmp_host_mg_pkg.sv cnmp_prio_enc.sv cnmp_arb_rr.sv cnmp_host_mg_slots.sv cnmp_fv_host_mg_slots.sv --top cnmp_fv_host_mg_slots
prep -top cnmp_fv_host_mg_slots

[files]
rtl/common/cnmp_pkg.sv
rtl/host/cnmp_host_mg_pkg.sv
rtl/common/cnmp_prio_enc.sv
rtl/common/cnmp_arb_rr.sv
rtl/host/cnmp_host_mg_slots.sv
dv/formal/cnmp_fv_host_mg_slots.sv
