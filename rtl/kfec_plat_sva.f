-f rtl/kfec_common_sva.f
rtl/kfec_csr_checker.sv
rtl/kfec_stats_checker.sv
rtl/kfec_queue_sched_checker.sv
rtl/kfec_irq_checker.sv
