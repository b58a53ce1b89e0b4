rtl/sched/hmb_sched_sva.sv
