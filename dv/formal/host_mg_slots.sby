[tasks]
reach
ownership

[options]
reach: mode cover
reach: depth 16
ownership: mode prove
ownership: depth 4

[engines]
reach: smtbmc yices
ownership: smtbmc yices

[script]
! sed -e 's/NUM_TENANTS = 16;/NUM_TENANTS = 2;/' -e 's/TENANT_W = 4;/TENANT_W = 1;/' -e 's/NUM_CHANNELS = 12;/NUM_CHANNELS = 2;/' -e 's/NUM_DEST = 24;/NUM_DEST = 4;/' -e 's/DEST_W = 5;/DEST_W = 3;/' -e 's/MERGE_SLOTS = 256;/MERGE_SLOTS = 2;/' -e 's/MSLOT_W = 8;/MSLOT_W = 1;/' -e 's/GEN_W = 4;/GEN_W = 1;/' cnmp_pkg.sv > cnmp_pkg_small.sv
read_slang cnmp_pkg_small.sv cnmp_host_mg_pkg.sv cnmp_prio_enc.sv cnmp_arb_rr.sv cnmp_host_mg_slot.sv cnmp_host_mg_slot_group.sv cnmp_host_mg_slots.sv cnmp_fv_host_mg_slots.sv --top cnmp_fv_host_mg_slots
prep -top cnmp_fv_host_mg_slots

[files]
rtl/common/cnmp_pkg.sv
rtl/host/cnmp_host_mg_pkg.sv
rtl/common/cnmp_prio_enc.sv
rtl/common/cnmp_arb_rr.sv
rtl/host/cnmp_host_mg_slot.sv
rtl/host/cnmp_host_mg_slot_group.sv
rtl/host/cnmp_host_mg_slots.sv
dv/formal/cnmp_fv_host_mg_slots.sv
