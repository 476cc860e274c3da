rtl/txsched/bln_unscheduled_prio.v
rtl/txsched/bln_tx_prep.v
rtl/txsched/bln_tx_format.v
rtl/txsched/bln_tx_scheduler.v
