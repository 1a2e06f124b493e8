[tasks]
pick_one_rank
pick_two_ranks
candidates

[options]
mode prove
pick_one_rank: depth 1
pick_two_ranks: depth 1

# Bitwuzla decides the one-step check with all fourteen candidates in about
# a minute, where yices gave no answer within several minutes.
[engines]
pick_one_rank: smtbmc bitwuzla
pick_two_ranks: smtbmc bitwuzla
candidates: abc pdr

[script]
pick_one_rank: read_slang -DSYNTHESIS -DFORMAL -DFREE_CANDIDATES -G NUM_RANKS=1 bsl_axi_pkg.sv bsl_pkg.sv bsl_queue_decode.sv bsl_cmd_queue.sv bsl_sched_pkg.sv bsl_sched_cand.sv bsl_sched_pick.sv bsl_sched_entry.sv bsl_sched_bank.sv bsl_sched_land.sv bsl_sched.sv bsl_sched_bind.sv bsl_queue_rules_formal.sv bsl_pick_rules_formal.sv bsl_sched_harness_formal.sv bsl_sched_pick_formal.sv --top bsl_sched_pick_formal
pick_two_ranks: read_slang -DSYNTHESIS -DFORMAL -DFREE_CANDIDATES -G NUM_RANKS=2 bsl_axi_pkg.sv bsl_pkg.sv bsl_queue_decode.sv bsl_cmd_queue.sv bsl_sched_pkg.sv bsl_sched_cand.sv bsl_sched_pick.sv bsl_sched_entry.sv bsl_sched_bank.sv bsl_sched_land.sv bsl_sched.sv bsl_sched_bind.sv bsl_queue_rules_formal.sv bsl_pick_rules_formal.sv bsl_sched_harness_formal.sv bsl_sched_pick_formal.sv --top bsl_sched_pick_formal
candidates: read_slang -DSYNTHESIS -DFORMAL -G NUM_RANKS=2 bsl_axi_pkg.sv bsl_pkg.sv bsl_queue_decode.sv bsl_cmd_queue.sv bsl_sched_pkg.sv bsl_sched_cand.sv bsl_sched_pick.sv bsl_sched_entry.sv bsl_sched_bank.sv bsl_sched_land.sv bsl_sched.sv bsl_queue_rules_formal.sv bsl_pick_rules_formal.sv bsl_sched_harness_formal.sv bsl_sched_pick_formal.sv --top bsl_sched_pick_formal
prep -top bsl_sched_pick_formal
pick_one_rank: cutpoint w:u_harness.u_sched.cand
pick_two_ranks: cutpoint w:u_harness.u_sched.cand

[files]
rtl/pkg/bsl_axi_pkg.sv
rtl/pkg/bsl_pkg.sv
rtl/frontend/bsl_queue_decode.sv
rtl/frontend/bsl_cmd_queue.sv
rtl/backend/bsl_sched_pkg.sv
rtl/backend/bsl_sched_cand.sv
rtl/backend/bsl_sched_pick.sv
rtl/backend/bsl_sched_entry.sv
rtl/backend/bsl_sched_bank.sv
rtl/backend/bsl_sched_land.sv
rtl/backend/bsl_sched.sv
dv/formal/bsl_sched_bind.sv
dv/formal/bsl_queue_rules_formal.sv
dv/formal/bsl_pick_rules_formal.sv
dv/formal/bsl_sched_harness_formal.sv
dv/formal/bsl_sched_pick_formal.sv
