[tasks]
reach
order
entries
flags
flags_reach

[options]
reach: mode cover
reach: depth 6
order: mode bmc
order: depth 6
entries: mode bmc
entries: depth 8
flags: mode bmc
flags: depth 8
flags_reach: mode cover
flags_reach: depth 8

[engines]
# Bitwuzla proves the entries and order tasks at the same depths in a third and a half of
# the time that abc bmc3 takes.
reach: smtbmc yices
order: smtbmc bitwuzla
entries: smtbmc bitwuzla
flags: abc bmc3
flags_reach: smtbmc yices

[script]
reach: read_slang cnmp_pkg.sv cnmp_rank_mbx_pkg.sv cnmp_prio_enc.sv cnmp_fifo_flop.sv cnmp_fv_ram_1r1w.sv cnmp_rank_decoder.sv cnmp_rank_mailbox.sv cnmp_rank_slots.sv cnmp_fv_rank_mailbox.sv --top cnmp_fv_rank_mailbox
order: read_slang cnmp_pkg.sv cnmp_rank_mbx_pkg.sv cnmp_prio_enc.sv cnmp_fifo_flop.sv cnmp_fv_ram_1r1w.sv cnmp_rank_decoder.sv cnmp_rank_mailbox.sv cnmp_rank_slots.sv cnmp_fv_rank_mailbox.sv --top cnmp_fv_rank_mailbox
entries: read_slang -D ENTRIES cnmp_pkg.sv cnmp_rank_mbx_pkg.sv cnmp_prio_enc.sv cnmp_fifo_flop.sv cnmp_fv_ram_1r1w.sv cnmp_rank_decoder.sv cnmp_rank_mailbox.sv cnmp_rank_slots.sv cnmp_fv_rank_mailbox.sv --top cnmp_fv_rank_mailbox
flags: read_slang -D FLAGS cnmp_pkg.sv cnmp_rank_mbx_pkg.sv cnmp_prio_enc.sv cnmp_fifo_flop.sv cnmp_fv_ram_1r1w.sv cnmp_rank_decoder.sv cnmp_rank_mailbox.sv cnmp_rank_slots.sv cnmp_fv_rank_mailbox.sv --top cnmp_fv_rank_mailbox
flags_reach: read_slang -D FLAGS cnmp_pkg.sv cnmp_rank_mbx_pkg.sv cnmp_prio_enc.sv cnmp_fifo_flop.sv cnmp_fv_ram_1r1w.sv cnmp_rank_decoder.sv cnmp_rank_mailbox.sv cnmp_rank_slots.sv cnmp_fv_rank_mailbox.sv --top cnmp_fv_rank_mailbox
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
