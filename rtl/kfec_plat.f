-f rtl/kfec_common.f
rtl/kfec_stats.sv
rtl/kfec_csr.sv
rtl/kfec_queue_sched.sv
rtl/kfec_irq.sv
