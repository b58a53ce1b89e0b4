rtl/sched/hmb_sched_ffs.sv
rtl/sched/hmb_sched_pick.sv
rtl/sched/hmb_sched_status.sv
rtl/sched/hmb_sched_batch.sv
rtl/sched/hmb_sched_prep.sv
rtl/sched/hmb_sched_slots.sv
rtl/sched/hmb_sched_walk.sv
rtl/sched/hmb_sched.sv
