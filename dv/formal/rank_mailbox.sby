[tasks]
reach
order

[options]
reach: mode cover
reach: depth 6
order: mode bmc
order: depth 6

[engines]
reach: smtbmc yices
order: abc bmc3

[script]
read_slang cnmp_pkg.sv cnmp_rank_mbx_pkg.sv cnmp_prio_enc.sv cnmp_fifo_flop.sv cnmp_fv_ram_1r1w.sv cnmp_rank_decoder.sv cnmp_rank_mailbox.sv cnmp_rank_slots.sv cnmp_fv_rank_mailbox.sv --top cnmp_fv_rank_mailbox
prep -top cnmp_fv_rank_mailbox

[files]
rtl/common/cnmp_pkg.sv
rtl/rank/cnmp_rank_mbx_pkg.sv
rtl/common/cnmp_prio_enc.sv
rtl/common/cnmp_fifo_flop.sv
dv/formal/cnmp_fv_ram_1r1w.sv
rtl/rank/cnmp_rank_decoder.sv
rtl/rank/cnmp_rank_mailbox.sv
rtl/rank/cnmp_rank_slots.sv
dv/formal/cnmp_fv_rank_mailbox.sv
