[options]
mode prove

[engines]
abc pdr

# Cut the pick's decisions, which the harness keeps to the pick facts that
# the pick proof shows, and the decoder's outputs, which it keeps to the
# admitted banks and rows. Cut the queue's dependencies and forwards and the
# page, age, group, forward and landing state to free values, because they
# only gate or rank candidates and the property must hold whatever they say.
[script]
read_slang -DSYNTHESIS -DFORMAL bsl_axi_pkg.sv bsl_pkg.sv bsl_queue_decode.sv bsl_cmd_queue.sv bsl_sched_pkg.sv bsl_sched_cand.sv bsl_sched_pick.sv bsl_sched_entry.sv bsl_sched_bank.sv bsl_sched_land.sv bsl_sched.sv bsl_queue_rules_formal.sv bsl_pick_rules_formal.sv bsl_sched_harness_formal.sv bsl_sched_bank_formal.sv --top bsl_sched_bank_formal
prep -top bsl_sched_bank_formal
cutpoint w:u_harness.u_sched.first w:u_harness.u_sched.second w:u_harness.u_sched.first_phase w:u_harness.u_sched.second_phase
cutpoint w:u_harness.u_queue.new_rank w:u_harness.u_queue.new_bank w:u_harness.u_queue.new_row w:u_harness.u_queue.new_col
cutpoint w:u_harness.u_queue.new_dep w:u_harness.u_queue.fwd w:u_harness.u_queue.fwd_wslot
cutpoint w:u_harness.u_sched.page_want w:u_harness.u_sched.aged w:u_harness.u_sched.audio_class w:u_harness.u_sched.reach
cutpoint w:u_harness.u_sched.write_group_r w:u_harness.u_sched.group_yield_r w:u_harness.u_sched.read_busy_r w:u_harness.u_sched.fwd_hold_r w:u_harness.u_sched.fwd_block_r w:u_harness.u_sched.land_hold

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
dv/formal/bsl_queue_rules_formal.sv
dv/formal/bsl_pick_rules_formal.sv
dv/formal/bsl_sched_harness_formal.sv
dv/formal/bsl_sched_bank_formal.sv
